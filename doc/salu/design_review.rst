========================================
Titania-CMS stateful stage design review
========================================

Before any RTL was written, the stage's plan was reviewed by a reviewer who had no part in it and got only the requirements and the plan. The reviewer worked concrete cases through the plan and reported the faults below, each with its failing case. The plan was fixed before the specification and the RTL were written. Every serious finding has a required test or run in ``make test`` or ``make synth-salu``.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - 8-bit counters that add A. Two requests back to back on indices 0 and 1 of one word, nothing else in flight. The second skips its read because the first will supply the word, but the first supplies only the base word, so the second's field is taken from stale read data. Two Bloom bits in one word fail the same way.
     - Serious
     - R skips the read only when a source will supply the field: a same-word source at distance 2 or 3, a known-word op at distance 1, or a same-field request at distance 1.
     - ``salu_fields_large`` and ``salu_fields_small``: every width, two and three requests in a row on different fields of one word at distances 1, 2 and 3, with ``RAM_READS`` and the wrapper's read enables checked against the rules after each.
   * - R1 (entry e, +1), two requests to other words, R2 (entry e, +1), back to back. R1 writes at the edge of R2's read, so R2 reads the old value, and when R2 is in M no register holds R1's word. R2 writes v+1 instead of v+2. A CPU write in X at R2's M stage was also left out of M's sources.
     - Serious
     - A history register H after W. M's sources in order: a known-word op in X, the op in W, H, the read data.
     - ``salu_dependences_large`` and ``salu_dependences_small``: a dependence at distances 1, 2, 3 and 4 for every source kind (request, WRITE, READ_CLEAR, fill word) against every consumer kind (request, READ, READ_CLEAR), on the same entry, another field of the word and the next word. ``make formal`` proves with free input that every response, CPU read data and ``STATUS.BUSY`` equal the sequential model to depth 19 (task ``order``), which holds a dependence at distance 1 and a CPU read behind a request on the same word. Dependences at distances 2 to 4 and a write-combined run of three requests lie beyond that depth and are covered by these tests only, with the same model check bound to the stage in simulation (stateful stage formal proofs, "What is not proved").
   * - Software starts a fill in the first cycle after reset. Its words run ahead of the clear and are wiped, or meet the clear on one tile's write port, and a CPU read above the clear front returns unwritten SRAM.
     - Serious
     - CPU and fill commands are refused with ``PSLVERR`` until ``STATUS.READY``.
     - ``salu_clear_commands_large`` and ``salu_clear_commands_small``: READ, WRITE and FILL commands from the first cycle after reset and throughout the clear, each refused, and the same commands completing from the cycle in which ``STATUS.READY`` first reads 1. ``make formal`` proves that no tile word is read in the cycle in which the clear or a write reaches it (task ``ram``, unbounded).
   * - Ready is registered, so the request accepted in an ``APPLY``'s access cycle still enters. If the copy lands at the end of that cycle, that request is decoded with the new width right behind one with the old, inside one forwarding window, and a change from width 8 to 32 at one base wipes bytes 1 to 3 of the word.
     - Serious
     - The boundary of an ``APPLY`` is its access cycle, the copy takes effect one cycle later, and an ``APPLY`` that moves a region lowers ready in the three cycles after the access cycle.
     - ``salu_apply_traffic_large`` and ``salu_apply_traffic_small``: ``APPLY`` of width, base, size and enable changes under full-rate traffic on the same words, at offsets of -2 to +4 cycles from pinned requests, every request checked against the model; conditions-only ``APPLY`` with no ready drop. ``make formal`` proves that ``req_ready_o`` is low in the three cycles after a region-moving ``APPLY`` and low only in the stated cases (task ``control``, unbounded).
   * - Budgets. The loop was about 2.0 ns at the slow corner, 2.2 ns through the insert, with no room for the 64-bit changed-word compare. The CPU bound of ``CPU_WAIT + L + 2`` left no cycle for a register between APB and the access unit. An idle rule of 8 cycles left no margin with ``L`` up to 8.
     - Minor
     - Changed-word compare and write decision in W, and the insert kept off the loop. CPU bound ``CPU_WAIT + L + 4`` from the APB access. Idle rule after 16 cycles.
     - ``make synth-salu`` (met at 2.5 ns, see the README), ``salu_target_cpu_wait`` and ``salu_target_cpu_wait_small``, ``salu_target_idle`` and ``salu_target_idle_small``. ``make formal`` proves the CPU bound for ``CPU_WAIT`` of 0 to 3 (task ``control``, unbounded), and ``make pnr`` lays out the large stage at 2.5 ns with no negative slack at either corner.

The reviewer also checked, and found holding, the M stage with the 128-to-1 read mux (about 1.5 to 1.7 ns) and a latency of 6 or 7 against the bound of 8. Write combining was added to the plan after this review. It follows the same forwarding rules and is covered by ``salu_target_one_entry`` (one read and one write for a million requests on one entry) and by the memory read and write counts that every test checks.

Findings after the RTL
======================

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The stage is held in reset with its clock running. The array's clear ran whenever ready was low, so it wrote word 0 of every tile at every edge of the reset.
     - Minor (power)
     - A reset flop starts the clear on the first edge after the release, so the stage makes no tile access in reset. The clear now ends one edge later, inside the interface's bound.
     - ``salu_reset_hold_large`` and ``salu_reset_hold_small``, and a check in every top-level test that no RAM, pipeline-register or clock-gate enable is seen at an edge in reset.

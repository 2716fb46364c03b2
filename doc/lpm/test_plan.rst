================================
Titania-CMS LPM lookup test plan
================================

The LPM lookup is verified at its top, ``tcms_lpm_top``, against one transaction-level reference model, ``dv/lpm/model/tcms_lpm_ref_pkg.sv``, written from the LPM lookup interface without reading the RTL. The model holds the route set and answers a lookup by a plain longest-prefix search over it. It keeps the number of valid entries in every candidate bucket with the specified hashes, so it predicts every ``FULL``, and it gives the entry counts, the level ranges and the RAM reads of each op. Every expected value comes from the model or from the interface's timing rules, which the testbench applies itself.

Every test is listed in ``dv/lpm/tests.list`` as required, runs under ``make test`` on a fixed seed, starts from a random register state of the top with assertions on, and ends with ``TEST PASSED`` or ``TEST FAILED``.

Testbench
=========

The top-level testbench (``dv/lpm/top/tb_tcms_lpm_top.sv``) drives the lookup port at full rate or with random gaps and runs an APB master. Its keys are random or lie under known routes, some with the last prefix bit turned, and while a command runs part of them lie under the command's route. It checks in every cycle, without any call from the test:

* ``lkp_ready_o`` against the interface's timing: low in reset, in cycles 0 to ``R`` after the release, in cycles ``a + 2`` to ``a + R + 1`` of a ``CLEAR``, and in the bubble of an op that has waited ``UPDATE_WAIT`` cycles. Ready must not change inside a cycle;
* every response exactly ``L = 8`` cycles after its acceptance, and no response otherwise;
* every APB access phase: ``pslverr_o``, and ``prdata_o`` for reads, against a register model with the refusal rules, ``STATUS``, ``RESULT``, the counters with their clear-on-write race, ``INT_STATUS`` with its W1C race, the ranges and the entry counts. Outside access phases ``prdata_o`` is 0 and ``pslverr_o`` low;
* ``irq_o`` against ``INT_STATUS`` and ``INT_ENABLE``;
* outputs low in reset, and no RAM, pipeline-register or clock-gate enable at a clock edge that sees ``rst_ni`` low.

The testbench keeps two copies of the model. The first takes each command in its APB access cycle. The second takes a changing command when its write op enters the pipeline, by the command timing, so it holds the route set that each op sees. Each response is checked by two rules:

* the hitless rule of the Order section: a lookup accepted up to the access cycle sees the route set without the command, a lookup accepted after the completion cycle sees it, and a lookup in between sees one or the other, never the old one after a lookup has seen the new one (the model's ``lookup_before`` gives the old answer);
* the order of op entry: the response equals the answer of the second copy. This is stricter than the hitless rule and follows from the Order section and the exact command timing.

A probe bound to ``tcms_ram_1r1w``, ``tcms_pipe_reg`` and ``tcms_clock_gate`` (``dv/salu/top/tcms_salu_enable_probe.sv``) counts their enables. At the end of every test the wrapper read enables since the last reset must equal the sum of the model's ``lookup_reads`` and ``probe_reads`` over every op, taken from the second copy. The test then reads ``ROUTES``, ``STATUS``, every ``NODES_j``, ``SEGMENT_NODES_s`` and ``RANGE_j`` and every counter, finds every stored route with ``FIND`` and reads them all again.

Tests
=====

Each test runs on the large and the small build unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``lpm_smoke``
     - ``ID``, ``PARAMS``, a nested chain and the default route, lookups with gaps and at full rate, one command of each kind
   * - ``lpm_registers``
     - Reset values of every mapped register, read-write masks, writes to read-only registers, ``CMD`` reading 0, ignored address bits, every unmapped address with ``PSLVERR``, counters cleared by a write, ``INT_STATUS`` cleared bit by bit
   * - ``lpm_commands``
     - Every command and result code, key bits below the length ignored, the default route, routes of length 1 and ``KW``, routes of every length under one key, a nested chain deleted from the longest route down, ``FULL`` in a level that owns no segment, ``CLEAR``, ``OP`` 0
   * - ``lpm_refusals``
     - ``CMD`` refused for a length above ``KW`` (``INSERT``, ``DELETE``, ``FIND``), for codes 6 and 7, while busy (every code, and the last busy cycle), ``LOOKUP`` and ``CLEAR`` taken with such a length, a command taken in the completion cycle of the one before, range writes refused while busy and during a ``CLEAR``
   * - ``lpm_races``
     - ``LOOKUPS``, ``HITS``, ``MISSES`` and ``DEFAULTS`` written at -2 to +2 cycles from their increment, ``FULLS``, ``NOT_FOUNDS`` and a W1C of ``INT_STATUS`` around the completion cycle, ``BUBBLES`` in the bubble cycle and after it, with every interrupt enabled
   * - ``lpm_random_full``, ``_gaps``, ``_dense``, ``_test_en``
     - Realistic route sets (IPv4 /8 to /32, mostly /24, on the small build; IPv6 /32 to /64, mostly /48 and /64, on the large build) with nested routes and routes that share a node, then a random command stream under lookups: inserts, replaces, deletes of stored and missing routes, ``FIND``, ``LOOKUP``, the default route, routes of length ``KW`` and 1 to 4, range writes, ``CLEAR``, ``UPDATE_WAIT`` from 0 to 255, counter and interrupt writes, refused commands, STATUS polling and chains of commands each taken in the completion cycle of the one before. ``_dense`` nests most routes. ``_test_en`` holds ``test_en_i`` high. ``lpm_random_full`` and ``lpm_random_dense`` also run on the formal build, whose tables of 8 entries make ``FULL`` common. ``lpm_random_full_small_1`` also runs in Verilator
   * - ``lpm_reset_clear``
     - Resets of 1, 2, 3 and 300 cycles, one asserted early in a cycle, with lookups waiting and APB transfers through the reset. An access in the first cycle after the release (``CMD``, ``STATUS``, ``RANGE_j``). The first lookup accepted in cycle ``R + 1``, ``STATUS.READY``, ``CMD`` and ``RANGE_j`` refused in cycle ``R + L`` and taken in ``R + L + 1``
   * - ``lpm_reset_traffic``
     - Reset under lookups, before the probe of an ``INSERT`` enters, between its probe and write, between its write and completion, in the sweep of a ``CLEAR``, in the clear after reset, asserted early in a cycle and as a pulse of one edge. After each, a lookup and an access in the first cycle, the clear timing, empty tables and the reset ranges
   * - ``lpm_review_l1``
     - Range writes that run past the last segment, that wrap in four or five bits, that overlap one or two levels, with counts that are not a power of two, on levels that hold nodes and while busy, each refused with ``PSLVERR`` and nothing changed; ranges at the limits taken. Large build: levels 4 to 14 on segments 0 to 10 by legal writes, level 15 emptied, the review's range (first 12, count 8) refused and first 12, count 4 taken, a /64 route for each value of the segment bits (5 goes to segment 13), then level 15 on segments 8 to 15 after levels 12 to 14 are emptied. Small build: the same with level 7 on segment 3, then on segments 2 and 3. Every route is looked up from the port (review finding L1)
   * - ``lpm_review_l2``
     - ``CLEAR`` under full lookup load at ``UPDATE_WAIT`` 0, 16 and 255 and with gaps: completion in cycle ``a + R + L + 2`` measured at ``irq_o``, within ``R + L + 8``, ``lkp_ready_o`` low in exactly ``R`` cycles, no bubble counted; route commands at ``UPDATE_WAIT`` 0 measured separately (review finding L2)

Targets
=======

These tests measure the figures of the interface's Measured figures section, print them, and fail when a requirement is missed.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``lpm_target_throughput`` (large and small)
     - 1,000,000 lookups of random keys and keys under stored routes, with ``lkp_valid_i`` always high, against about 3,700 (large) or 2,700 (small) realistic routes, with an ``INSERT`` or ``DELETE`` every 20,000 cycles: accepted lookups per cycle from the first to the last acceptance, and every low-ready cycle a bubble or a clear cycle. Every response is checked against the model
   * - ``lpm_target_latency`` (large and small)
     - Cycles from acceptance to response of every lookup, measured at the port, with gaps and at full rate under commands
   * - ``lpm_target_hitless`` (large and small)
     - 600 commands, one every 64 cycles at ``UPDATE_WAIT`` 16 under full lookup load, mostly ``INSERT`` and ``DELETE`` with some ``FIND``, ``DELETE`` of missing routes and replaces: every lookup by the hitless rule and the order of op entry, and the low-ready cycles equal to two per changing command and one per other command, at the port and in ``BUBBLES``
   * - ``lpm_target_command_time`` (large and small)
     - ``INSERT`` of a new and of a stored route, ``INSERT`` refused as ``FULL``, ``DELETE`` of a stored and of a missing route, ``FIND`` of both, and ``LOOKUP`` at ``UPDATE_WAIT`` 0, 1, 16 and 255 under full load: completion measured at ``irq_o`` against ``a + 2W + 2L + 5`` or ``a + W + L + 3`` and the bound ``2W + 2L + 8``, and the bubbles of each. ``CLEAR`` against ``R + L + 8``
   * - ``lpm_target_tables`` with ``+table=routes`` (large and small)
     - Random routes of lengths 9 to 16, which need no node entry, inserted until 48 ``FULL`` in a row or twice the table size: ``ROUTES`` never above 16,384 (large) or 4,096 (small), every result as the model predicts
   * - ``lpm_target_tables`` with ``+table=segments`` (large and small)
     - For each segment in turn, the last level alone owns it and routes of length ``KW`` are inserted the same way: ``SEGMENT_NODES_s`` never above 2,048, every result as the model predicts, 64 stored routes found after each segment
   * - ``lpm_target_fill`` with ``+fill=routes`` (large and small)
     - The last level owns every segment (16 or 4) and every other hashed level none. Random routes of length ``KW`` until the first ``FULL``: the share of the route table stored, at least 70%
   * - ``lpm_target_fill`` with ``+fill=nodes`` (large and small)
     - The same with the last level on segments 0 to 7 (large) or 0 and 1 (small): the share of the level's node entries stored at the first ``FULL``, at least 70%. ``lpm_target_fill_nodes_4_large`` repeats it on four segments, where the route table is at most half full (review finding L3)
   * - ``lpm_target_reads`` (large and small)
     - Wrapper read enables against the read rule after loading routes under lookups, after 50,000 lookups with gaps, and after 300 random commands under full load
   * - ``lpm_target_idle`` (large and small)
     - No RAM, pipeline-register or clock-gate enable, on the free-running clock, for 256 cycles from 16 cycles after the latest acceptance, APB access or command completion: after the clear after reset, each command kind, a ``RESULT`` read, lookups at full rate and with gaps, register accesses, an unmapped access, refused commands and range writes, and for 4,000 cycles after a reset. The run with ``test_en_i`` high is ``lpm_random_test_en``

Requirements
============

The customer's requirements for the block are covered as follows:

* resets alone, in mid-traffic and with an access in the first cycle after each, by ``lpm_reset_clear`` and ``lpm_reset_traffic``;
* a random register state at the start and assertions on, by every test through the test list;
* backpressure and errors, by the random gaps of the lookup driver, the bubbles, ``CLEAR`` and every refusal;
* the stated targets, by the ``lpm_target_*`` tests above.

Not checked
===========

The tests do not check:

* the wrap of the 32-bit counters, because a counter cannot be preset and 2^32 events take too long;
* which of the two tables refused an ``INSERT`` as ``FULL`` when both are near full, because the model gives the result only;
* ``pready_o`` outside access phases and the response outputs while ``rsp_valid_o`` is low, which the interface leaves open.

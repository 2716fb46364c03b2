====================================
Titania-CMS stateful stage test plan
====================================

The stage is verified against one transaction-level reference model, ``dv/salu/model/tcms_salu_ref_pkg.sv``, written from the stateful stage interface without reading the RTL. It applies requests and CPU ops one at a time in the order in which they enter the pipeline, with the programs, the staging copy and its checks, errors, the array, CPU read data, every register and counter, and the memory read and write counts of the interface's rules. Its action functions (``dv/salu/model/tcms_salu_ref_alu_pkg.sv``) give the new halves, predicate and result of one request on one entry. Every expected value comes from these two packages.

Every test is listed in ``dv/salu/tests.list`` as required, runs under ``make test`` on a fixed seed, starts from a random register state with assertions on, and ends with ``TEST PASSED`` or ``TEST FAILED``.

Testbench
=========

The top-level testbench (``dv/salu/top/tb_tcms_salu_top.sv``) drives the request port at full rate and with random gaps, runs an APB master, and checks in every cycle, without any call from the test:

* ``req_ready_o`` against the model, which is low only in the clear, in the three cycles after a region-moving ``APPLY`` and in predicted CPU bubbles;
* every response exactly 6 cycles after its acceptance (result, predicate and error), and no response otherwise;
* ``irq_o``, and every APB access phase (``pslverr_o``, and ``prdata_o`` for reads), with ``prdata_o`` 0 and ``pslverr_o`` low outside access phases;
* outputs low in reset, and the clear ending within 160 cycles of the release;
* no RAM, pipeline-register or clock-gate enable at any clock edge that sees ``rst_ni`` low, counted by the probe below.

At the end of every test it reads the whole array through CPU READs and compares it and the counters with the model. A probe bound to ``tcms_ram_1r1w``, ``tcms_pipe_reg`` and ``tcms_clock_gate`` counts the RAM read, write and clear enables, the pipeline-register enables and the clock-gate enables, and the RAM counts are compared with the model's.

The execute unit's datapath has its own testbench (``dv/salu/unit/tb_tcms_salu_alu.sv``), which drives ``tcms_salu_alu`` and ``tcms_salu_result`` directly.

Tests
=====

Each top-level test runs on the large and the small build unless the table says otherwise.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``salu_smoke``
     - ``ID``, ``PARAMS``, ``STATUS``, one counter program
   * - ``salu_widths``
     - Every width with an adder, then random actions, at full rate and with gaps
   * - ``salu_errors``
     - Disabled programs, indices outside the region and at its largest index, a region of the whole index space, a disabling ``APPLY``, ``ERRORS`` and ``REQ_ERROR``
   * - ``salu_registers``
     - Reset values, read-write masks, writes to read-only registers, ``CMD`` reading 0, ignored address bits, every unmapped address, RC counters, W1C
   * - ``salu_interrupts``
     - Each interrupt source with its enable, W1C in the event cycle and in the first cycle the bit reads 1
   * - ``salu_random_full``, ``_gaps``, ``_dense``, ``_long``, ``_hot``, ``_test_en``
     - Random programs and regions of every width, overlapping regions of one width, some refused ``APPLY``\ s, traffic at full rate and with gaps, CPU READ, WRITE, READ_CLEAR and FILL and ``APPLY``\ s under traffic, counter clears, ``CPU_WAIT`` from 0 to 255, on several seeds. ``_test_en`` holds ``test_en_i`` high (small build). ``salu_random_full_small_1`` also runs in Verilator
   * - ``salu_bubbles``
     - Every command kind at ``CPU_WAIT`` 0, 1, 2, 5 and 16 under full load, a free cycle just before the bubble, a bubble inside an ``APPLY`` window
   * - ``salu_fields``
     - Every width, two and three requests on fields of one word at distances 1, 2 and 3, with exact read and write counts after each (review finding S1)
   * - ``salu_dependences``
     - Request, WRITE, READ_CLEAR and fill word as source against request, READ and READ_CLEAR as consumer, at distances 1 to 4, on the same entry, another field and the next word, pinned to exact cycles (review finding S2)
   * - ``salu_clear_commands``
     - READ, WRITE and FILL from the first cycle after reset and throughout the clear, all refused, and accepted from the cycle in which ``STATUS.READY`` first reads 1 (review finding S3)
   * - ``salu_apply_traffic``
     - Width, base, size and enable changes under full-rate traffic on the same words, ``APPLY`` at -2 to +4 cycles from pinned requests, conditions-only ``APPLY`` with no ready drop, back-to-back ``APPLY`` (review finding S4)
   * - ``salu_overlap``
     - Four programs of one width on overlapping regions, alternating at distances 1 to 3
   * - ``salu_reset_traffic``
     - Resets in mid-traffic, in a fill, in an ``APPLY`` window and after a command, pulses of one edge, and a request and an APB access in the first cycle after reset
   * - ``salu_refusals``
     - ``APPLY`` refused for each reason with exact region-end boundaries, overlap allowed and refused, commands refused while busy (the last busy cycle and the first free one), out of range, with a count of 0 and with OP 6 and 7
   * - ``salu_rtl_review_runs``
     - Runs of one to four requests on one word ended by a gap, another word, an error, READ, WRITE, READ_CLEAR or a fill word, followed by requests at distances 1 to 4, with exact counts
   * - ``salu_rtl_review_storm``
     - A dense mix on two words: overlapping programs, errors, CPU commands at ``CPU_WAIT`` 0 to 3 and 255, ``APPLY``\ s, counter clears and W1C at random
   * - ``salu_rtl_review_cpu_edges``, ``_last_busy``
     - A second command in the last busy cycle and the first free one, commands retried as busy ends under traffic, a fill of the whole array under full load
   * - ``salu_rtl_review_reset_states``
     - Reset during a fill, a pending READ_CLEAR, an ``APPLY`` window and with responses in flight
   * - ``salu_rtl_review_clear_races``
     - Counter writes and W1C writes at every offset around their events
   * - ``salu_rtl_review_apply_bubble``, ``_apply_clear``
     - CPU bubbles around ``APPLY`` windows, region-moving ``APPLY``\ s through the end of the clear
   * - ``salu_reset_hold``
     - ``rst_ni`` held low for 300 cycles at the start and for 200 to 400 cycles four times in mid-test, with the clock running, requests waiting on the port and random APB transfers driven through the reset, asserted in the middle of a cycle and just after an edge. No enable is seen in reset, the clear then makes exactly 128 clear edges (the words of the array below 128), a STATUS read set up in the release cycle completes, and the array reads all zero after a fill of the whole array
   * - ``salu_counter_wrap``
     - Each of ``REQUESTS``, ``RAM_READS``, ``RAM_WRITES``, ``ERRORS`` and ``BUBBLES`` preset to ``0xFFFFFFFD`` in the stage and in the model, then read after each of five single events (so at ``0xFFFFFFFF``, 0 and 2), cleared by a write and read after one more event. ``REQUESTS`` and ``ERRORS`` also cross the wrap in a burst at full rate. The events are requests, error requests, CPU READs and WRITEs, and CPU bubbles at ``CPU_WAIT`` 0
   * - ``salu_alu_large``, ``_small``, ``_formal``
     - Execute datapath: every opcode, compare, width and operand select with corner operands (0, 1, the width's maximum, the sign boundaries, equal operands), both condition units enabled and disabled, truth tables, ALU priority, output select, and 1,000,000 random programs. ``salu_alu_large`` also runs in Verilator

Targets
=======

These tests measure the figures of the interface's Measured figures section, print them, and fail when a requirement is missed.

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``salu_target_throughput_zipf`` (large and small)
     - 1,000,000 requests of eight random programs over regions of every width that cover the array, with Zipf 1.1 indices and ``req_valid_i`` always high: requests per cycle, the latency of every response, and the reads and writes against the rules
   * - ``salu_target_throughput_mixed`` (large and small)
     - The same with CPU commands at random ``CPU_WAIT`` and ``APPLY``\ s in the run: every window cycle low, every other low cycle a bubble
   * - ``salu_target_one_entry`` and its variants
     - 1,000,000 requests on one 64-bit entry (also one 16-bit and one 1-bit entry, two programs on one entry, and two fields of one word): one request per cycle, one RAM read and one RAM write by the counters and by the probe
   * - ``salu_target_cpu_wait`` (large and small)
     - One command at ``CPU_WAIT`` of 0, 1, 16 and 255 under full load: one bubble, completion within ``CPU_WAIT + L + 4``
   * - ``salu_target_reads_writes`` (large twice and small)
     - 200,000 requests on small overlapping regions with gaps, errors and CPU commands: ``RAM_READS``, ``RAM_WRITES`` and the wrapper's enables equal an independent count of the rules
   * - ``salu_target_idle`` (large and small)
     - No RAM, pipeline-register or clock-gate enable from 16 cycles after the last activity, for 256 cycles, after the clear, ``APPLY``\ s, requests, fills, read-and-clear, register accesses, refusals and a reset

Netlist run
===========

``make gatesim`` synthesizes the small build and runs its netlist with the platform's cell models and no timing, from unknown values (no random two-state start). The netlist uses its own file list (``dv/salu/gate/tb_tcms_salu_netlist.f``), which defines ``TCMS_SALU_NETLIST`` and leaves out every probe and property bound into internal modules. It runs these tests of ``dv/salu/tests.list`` with their seeds and plusargs, checked against the reference model as in ``make test``:

* ``salu_smoke_small``, ``salu_registers_small``;
* ``salu_random_full_small_2``, ``salu_random_gaps_small_1``;
* ``salu_bubbles_small``, ``salu_reset_traffic_small_1``.

A reset check (``dv/salu/gate/tb_tcms_salu_gate_reset.sv``) then runs on the netlist and on the RTL, both from unknown values. It holds ``rst_ni`` low for 8 cycles and checks that ``req_ready_o``, ``rsp_valid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low. For 300 cycles after the release it checks that these outputs are known in every cycle, that ``pready_o`` is high from the second cycle, that ``prdata_o`` is 0 and that ``req_ready_o`` rises 128 to 160 cycles after the release and stays high. It then reads ``ID``, ``PARAMS`` and ``STATUS``, sends one request to a disabled program, and checks its error response 6 cycles later and the ``REQUESTS`` and ``ERRORS`` counts. The unknown bits of ``rsp_result_o``, ``rsp_pred_o`` and ``rsp_error_o``, which carry no meaning while ``rsp_valid_o`` is low, are printed and not checked.

The netlist run does not check:

* the probe counts, so neither the RAM wrapper enables against the model's reads and writes, nor the enables in reset, nor the idle figure;
* the concurrent assertions of the RTL and the simulation copies of the proofs, which synthesis drops;
* the counter wrap, whose preset needs the counter register;
* timing, because the cell models run without delays.

Cover points
============

The cover points are SVA ``cover property`` statements in ``dv/salu/cover/``, which only ``make coverage`` compiles. Module ``tcms_salu_cover_points`` is bound to ``tcms_salu_top`` and sees only its ports. It decodes the APB transfers and keeps shadows of ``STAGE_REGION``, the region of every program as its ``APPLY`` was accepted, ``CPU_WAIT`` and ``FILL_COUNT``, from which it finds the word of each accepted request and whether it makes an access. Module ``tcms_salu_ram_cover_points`` is bound to the RAM wrapper ``tcms_ram_1r1w``, which the interface names as the observation point of the memory reads and writes. Neither module reads a signal inside the design. ``make coverage`` fails when a cover point is never hit.

A distance in the table is the difference of the acceptance cycles of two requests, which is also the difference of the cycles in which they enter the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - Two requests that make an access on one word at distance 1, 2, 3 and 4
     - ``salu_dependences``, ``salu_fields``, ``salu_random_*``
     - ``DepDistance1_C``, ``DepDistance2_C``, ``DepDistance3_C``, ``DepDistance4_C``
   * - A run of three requests on one word in consecutive cycles
     - ``salu_fields``, ``salu_rtl_review_runs``, ``salu_random_*``
     - ``RunOfThree_C``
   * - Requests on entries of every width
     - ``salu_widths``, ``salu_fields``, ``salu_random_*``
     - ``Width1_C``, ``Width8_C``, ``Width16_C``, ``Width32_C``, ``Width64_C``
   * - A request on the largest index of its region
     - ``salu_errors``, ``salu_random_*``
     - ``LargestIndex_C``
   * - An error response
     - ``salu_errors``, ``salu_random_*``
     - ``ErrorResponse_C``
   * - Every case of the predicate in a response that made an access
     - ``salu_random_*``, ``salu_fields``
     - ``PredCase0_C``, ``PredCase1_C``, ``PredCase2_C``, ``PredCase3_C``
   * - READ and WRITE accepted
     - ``salu_bubbles``, ``salu_dependences``, ``salu_random_*``
     - ``ReadCommand_C``, ``WriteCommand_C``
   * - READ_CLEAR and FILL accepted while requests are accepted in that cycle and the one before
     - ``salu_bubbles``, ``salu_random_*``, ``salu_rtl_review_runs``
     - ``ReadClearTraffic_C``, ``FillTraffic_C``
   * - A fill of the whole array
     - ``salu_rtl_review_cpu_edges``, ``salu_closure_whole_fill_small``
     - ``FillWholeArray_C``
   * - A CPU bubble with a request waiting (``req_ready_o`` low after the clear and outside an ``APPLY`` window)
     - ``salu_bubbles``, ``salu_target_cpu_wait``, ``salu_random_*``
     - ``CpuBubble_C``
   * - A command accepted under traffic at ``CPU_WAIT`` 0, and at 128 or more
     - ``salu_bubbles``, ``salu_rtl_review_cpu_edges``, ``salu_target_cpu_wait``, ``salu_random_*``
     - ``CpuWaitZero_C``, ``CpuWaitLarge_C``
   * - A refused command
     - ``salu_refusals``, ``salu_clear_commands``
     - ``CommandRefused_C``
   * - A region-moving ``APPLY`` with a request waiting in all three cycles of its window
     - ``salu_apply_traffic``, ``salu_random_*``
     - ``RegionApplyWindow_C``
   * - A conditions-only ``APPLY`` with requests accepted in its access cycle and the one before
     - ``salu_apply_traffic``, ``salu_rtl_review_apply_bubble``
     - ``ConditionsApplyTraffic_C``
   * - A refused ``APPLY``, and an ``APPLY`` that disables an enabled program
     - ``salu_refusals``, ``salu_errors``
     - ``ApplyRefused_C``, ``ApplyDisable_C``
   * - A counter cleared in the cycle after an acceptance
     - ``salu_rtl_review_clear_races``, ``salu_random_*``
     - ``CounterClearTraffic_C``
   * - ``irq_o`` rising, and a W1C write to ``INT_STATUS`` while it is high
     - ``salu_interrupts``, ``salu_errors``
     - ``InterruptRaised_C``, ``InterruptCleared_C``
   * - Reset asserted in the cycle after an acceptance
     - ``salu_reset_traffic``, ``salu_rtl_review_reset_states``
     - ``ResetMidTraffic_C``
   * - An APB transfer completed in the first cycles after reset, before the clear ends
     - ``salu_reset_traffic``, ``salu_clear_commands``
     - ``ApbAfterReset_C``
   * - At the RAM wrapper: a read and a write in one cycle, reads of two words in consecutive cycles, writes in consecutive cycles, the clear
     - most top-level tests
     - ``RamReadAndWrite_C``, ``RamReadsBackToBack_C``, ``RamWritesBackToBack_C``, ``RamClear_C``

Coverage closure
================

``salu_closure_whole_fill_small`` fills the whole array at ``CPU_WAIT`` 0 under full load with ``test_en_i`` high, then runs single-word READ, READ_CLEAR and WRITE commands under traffic. It is the second test that reaches ``FillWholeArray_C``, and the second that reaches the hold arm of the configuration registers, which only a free-running gated clock can reach.

Not tested
==========

* The formal build runs only the datapath testbench (``salu_alu_formal``) and the proofs, not the top-level tests.
* Counting a counter up to its wrap. ``salu_counter_wrap`` presets the counter register through the testbench, because 2\ :sup:`32` events cannot be simulated.
* APB transfers with wait states, which the stage never inserts.
* Unknown values beyond the random two-state start in ``make test``. The netlist run above starts from unknown values, and the RTL review ran its tests and twelve others in four states once, outside ``make test``.
* Dependences at distances 2 to 4 and write combining in a proof. The order proof reaches depth 19, so these are checked in simulation only (stateful stage formal proofs, "What is not proved").

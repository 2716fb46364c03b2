=============
Design review
=============

The plan was reviewed twice before design work, by reviewers who had only the requirements and the plan. Each row below is a failing case that held for the plan, the fix that the design carries, and the test or run that covers it. A row whose test does not exist yet says so.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An update bypasses the cache, hits, or evicts a victim and writes counter q. A younger update sharing q issues three or four cycles later, reads a stale word or one written on the same edge, and the B output held the older result for one cycle only.
     - Serious
     - Every result, victims included, stays a forward source through two cycles of commit history (stages C, H1 and H2), covering dependences at distances 2, 3 and 4.
     - ``core_dependences`` and ``core_dependences_small`` (distances 0 to 5 through hit, bypass and victim, with forwards from C, H1 and H2 required), ``core_murphi_victim_distance4``, ``core_murphi_victim_forward``, Murphi model ``pipeline_1way``
   * - One key every cycle: folds follow a target and a later update sees a fold one cycle ahead, stalls, or forwards from a fold that has no result.
     - Serious
     - A fold is an alias of its target for dependences, distances and forwarding.
     - ``core_same_tuple`` and ``core_same_tuple_small`` (one key at full rate, 2.000 and 1.000 updates per cycle, no bubble)
   * - Threshold 6, counters at 5, X (weight 3) then Y (weight 4) folds into X. The sequential order reports (K, 8), a group estimate would report (K, 12).
     - Serious
     - Counters use the group total W, each member's estimate uses its own prefix weight.
     - ``core_fold_prefix`` (the case itself, with the member 0, 1 and 2 cycles behind)
   * - Byte mode with several folds of weight 40,000 to 65,535 overflows a 16 or 17-bit weight. A fold into a target already in A makes B a three-input add.
     - Serious
     - Folds join only targets that have not entered A. W is 19 bits and the row compare 20 bits.
     - ``core_fold_max_weight``, ``core_saturation``, ``core_murphi_fold_after_a``
   * - Lane 1 idle, lane 0 accepts K1 then K2, and both issue together. Both pop a per-lane key queue in one cycle and reports carry the wrong keys.
     - Serious
     - One key FIFO in acceptance order with two pushes and two pops per cycle.
     - ``top_gaps_backpressure`` (per-lane gaps under report backpressure, every report's key checked against the model), ``reporter_large``
   * - Input at two updates per cycle against issue at about 1.77. Nothing stops the intake when the issue queue fills behind the hash pipeline, and updates are lost.
     - Minor
     - The intake accepts only with room in the issue queue and the key FIFO for everything in the hash pipeline.
     - ``top_gaps_backpressure`` and the throughput tests at full input rate, with the intake's reserved-room and the FIFO overflow assertions on
   * - An update misses, evicts a dirty line, and its row does not change. A write gated by the row mask leaves the victim's data under the new tag.
     - Minor
     - An allocating update always writes its way, clean or dirty. The row mask gates macro writes only.
     - ``core_alloc_nochange``, ``core_murphi_alloc_unchanged``
   * - A key cached clean in epoch 0 (copy 0) survives the flush. Two swaps later copy 0 is active again and the stale line hits.
     - Serious
     - The flush writes back dirty lines and invalidates every line of the old copy, in tags and data, before the drain.
     - ``core_copy_flip`` and ``core_copy_flip_small`` (one key across four epochs), ``core_murphi_flush_writeback``
   * - The queue is full. Lane 1 accepts B into its own skid buffer, and next cycle lane 0 accepts A, which overtakes B. A marker can overtake in the same way.
     - Serious
     - One ready for all lanes and one skid buffer for each cycle's pair. The marker goes in behind everything accepted.
     - ``top_gaps_backpressure``, ``top_swap_in_flight`` (swaps during full-rate traffic, order checked by the model)
   * - Disable, write a new seed that loads at once, enable. A repeated key moves to a fresh counter in mid-epoch and its estimate falls below its true count.
     - Serious
     - Pending values load at once only while disabled, idle and with the active copy untouched since it was cleared. Otherwise they wait for a marker.
     - ``top_cfg_marker`` (disabled with counts in the active copy: ``CMD.APPLY`` waits for the marker)
   * - A marker waits at the reporter behind stalled reports while software writes the threshold and the mask. The epoch gets the old mask and the new threshold.
     - Serious
     - The whole pending set is copied into one staged set when the marker is taken, and each unit loads its fields from it where the marker passes.
     - ``top_cfg_marker`` (configuration writes while a marker waits behind held reports, and in the marker's cycle)
   * - The issue stage (compares, youngest-match pick, fold target, both slot decisions, fanout) is about 22 gate levels (3.3 ns). The two-candidate filter lookup is about 2.9 ns.
     - Serious
     - A match stage P ahead of the issue stage I, with a lookahead head. The filter lookup takes two stages with a bypass of the previous cycle's inserts.
     - ``make synth``: met at 2.5 ns before layout, worst paths in the update engine
   * - Stage A as first drawn (forward mux, compare, select, subtract) is about 3.1 ns and cannot be split without breaking the dependence rule.
     - Serious
     - The ordered differences are formed in parallel, their borrows serve as the compares, and one-hot selects pick the minimum and each row's difference.
     - ``make synth``: met at 2.5 ns before layout. A first run with an area-leaning setting missed by 201 ps in this stage and is the reason the script builds for speed
   * - A busy LRU way made the update evict the next line, a hot one, giving 1.83 to 1.85 writes per update. Counting the reset clear adds 0.13, and swaps inside the run about 0.5.
     - Serious
     - Bypass when the LRU way is busy. The reset clear writes full tile words. The figure is defined within one epoch and excludes zero writes.
     - ``top_throughput_zipf``: 1.650 write enables per update
   * - A timer swap while the input is idle runs a drain of 16,384 cycles of reads, so the idle rule fails near any swap. The drain also read each tile word twice.
     - Serious
     - Idle means no update and no flush or drain. A touched bit per burst region lets the drain skip untouched regions, and each tile word is read once.
     - ``top_idle`` (after traffic, after a drain and after a timer swap while idle), ``drain_large``
   * - The target runs are about 3.1 million cycles of the full design against a ten-minute CI.
     - Minor
     - The long runs are separate tests that run in parallel.
     - ``make ci`` prints its wall time

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Words 6 and 7 of a bank share one 64-bit tile word. A write of word 6 and a read of word 7 on one edge return an undefined tile word, and no dependence exists to forward from.
     - Serious
     - The scoreboard delays by one cycle a RAM read that would meet a write of its pair word, which can only happen four cycles after the writer issued. The RAM wrapper asserts that no read and write of one pair word share a cycle.
     - ``core_pair_word``, ``ram_tiles``
   * - A swap falls between software's writes of the four key mask words, and the epoch runs with a mask that nobody configured.
     - Serious
     - ``CMD.APPLY`` marks the pending set complete. A marker copies the set only when it is applied.
     - ``top_cfg_marker`` (``CMD.APPLY`` at and around the marker), ``top_cfg_split_apply`` and ``top_cfg_split_apply_small`` (two mask words, a swap from each source without ``CMD.APPLY``, then the rest and ``CMD.APPLY``)
   * - Cache tags looked up in P go stale when an update in I allocates the way, and the younger update hits a line that now holds another counter.
     - Serious
     - Every update in P and in the lookahead head has its hit, miss and way corrected for each allocation, eviction and invalidation made before it issues.
     - ``core_stale_tag``, ``core_murphi_tag_fix_in_p``, ``core_murphi_tag_fix_same_cycle``
   * - When 64 flows fill the filter, a 65th heavy flow is never reported in that epoch.
     - Serious
     - A full filter replaces its oldest entry, so the report is emitted and the eviction is counted.
     - ``reporter_large``, ``reporter_formal`` (65 keys and more in one epoch)

Review of the clock gating and the queue storage
================================================

The clock gates and the new queue storage changed the architecture, so they were reviewed in the same way, by a reviewer who had no part in them. No serious fault was found. The cases that held include the key FIFO bound under a credit stall with held reports, a read and a write of one report FIFO tile word in one cycle, the report head under a toggling ``m_axis_tready_i``, report order across markers, reset during a tile read, and gate enables against the enables of the registers that each gate clocks.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Disabled and idle, software writes a new set and ``CMD.APPLY`` 41 cycles after the last drain response. The set loads at once and opens the hash seed gate inside the idle window.
     - Minor
     - The idle figure of the interface counts a ``CMD.APPLY`` that takes effect at once as activity.
     - Specification only. ``top_idle`` applies no configuration inside its windows
   * - The interface named only the counter RAM wrapper, so a testbench written from it misses the report FIFO's tile accesses.
     - Minor
     - The interface names both RAM wrappers and says that the report FIFO's enables count toward the idle figure only.
     - ``top_idle`` binds both wrappers
   * - The design guide gave two different gate counts and slacks, and the README older synthesis figures.
     - Minor
     - One set of figures from one ``make synth`` run in the design guide and the README.
     - ``make synth``
   * - The design guide listed the clock-gate wrapper twice.
     - Minor
     - One row.
     - None
   * - The formal proofs had not been run again after the gating change, and nothing checks that a gate's enable covers the enables of its registers, which the pass-through formal model relies on.
     - Minor
     - ``make formal`` runs in ``make ci`` on the gated RTL. The rule is checked by reading only (every group was read in the review), and it is listed as a known issue.
     - ``make formal``


Review of the RTL
=================

The RTL of the intake, the epoch manager, the drain, the reporter, the registers, the report FIFO and the top level, and every clock-gate instance, was reviewed in the same way by a reviewer who had no part in it. Each row gives a failing case of the RTL as it stood.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - ``epoch_tick_i`` is high through a reset, and the first transfer after it sets ``CTRL.TICK_EN``. The tick synchronizer left reset at 0, so the level looked like a rising edge, and a swap was held through the clear and ran after it.
     - Minor
     - The tick synchronizer and the edge flop leave reset at 1, so an edge is taken only once the tick has been seen low after reset.
     - ``top_review_tick_reset`` and ``top_review_tick_reset_small`` (tick high through two resets, then a real edge, then an edge during the clear)
   * - Software writes ``CMD.SWAP`` and reads ``STATUS`` at once. The read's access phase falls in the cycle the marker is taken, in which a swap is already in progress, but ``STATUS`` showed ``SWAP_BUSY`` 0 and ``IDLE`` 1, which also broke the rule that the block is idle for ``CMD.APPLY`` exactly when ``STATUS.IDLE`` is 1.
     - Minor
     - The epoch manager reports a swap in progress from the cycle in which the intake takes the marker.
     - ``top_review_status_marker`` and ``top_review_status_marker_small`` (``STATUS`` read back to back after ``CMD.SWAP`` from two offsets, one access phase in the marker cycle)
   * - A memory slave that waits for ``WVALID`` before it raises ``AWREADY``, which AXI4 allows. The drain held its write data until the address handshake, so both sides waited and the drain, and every later swap, hung.
     - Serious
     - The drain sends a burst's data once its address is on offer. The data of that burst may complete ahead of its address, and the next burst's data waits for its own address.
     - ``drain_large_aw_waits_for_w`` and ``drain_small_aw_waits_for_w`` (the drain unit testbench with a slave that takes an address only once its data is offered)
   * - ``STATUS`` is read with its access phase in the cycle an update is accepted into an empty block. The interface counted the update as in the block from that cycle, but ``STATUS.IDLE`` read 1, because the intake's busy flag is a register.
     - Minor
     - The interface counts an update from the cycle after its acceptance. Showing it in the acceptance cycle would put ``s_axis_tvalid_i`` into the read data path.
     - None (specification only)

Findings of the specification-based tests
=========================================

The block-level tests of the register, epoch and request-meeting rules and the unit tests of the registers and the epoch manager, written from the interface specification without the RTL, found these cases.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Software writes ``CMD.SWAP`` during the memory clear after reset and sets ``CTRL.ENABLE`` while updates wait at the lanes. When the clear ended, the updates were accepted one cycle before the held swap's marker, so epoch 0 counted them.
     - Minor
     - A swap held over the clear requests its marker in the first cycle after the clear, and the intake takes it ahead of the waiting updates. The interface says so in its reset section.
     - ``top_rules_held_in_clear_lanes`` and ``top_rules_held_in_clear_lanes_small``, and ``epoch_held``
   * - ``STATUS.SWAP_BUSY`` at the epoch manager's port in the cycle the marker is taken (the same fault as the second row of the RTL review, found independently).
     - Minor
     - As in the RTL review.
     - ``epoch_busy_marker`` and every ``epoch_*`` run, which check the marker cycle

Activity in reset
=================

A count of every RAM wrapper, pipeline register and clock-gate enable on each edge of a block held in reset with its clock running found this case.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Large build, ``rst_ni`` low for 100 cycles with ``clk_i`` running and every input idle. The sweep of the memory clear stood at tile word 0 for as long as reset was held, and its clear enable wrote all 512 counter tiles on every edge, about 170 times the write rate of the busiest traffic. No data was wrong, because the clear after the release rewrote every word.
     - Serious
     - The sweep starts on the first edge after the release, while ``clearing`` stays asserted from reset through the sweep. The interface's reset section states the rule.
     - ``top_reset_hold`` and ``top_reset_hold_small`` (from power-up, in mid-traffic and with every port driven in reset), and the reset check of ``make gatesim`` on the netlist and the RTL

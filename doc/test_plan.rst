=========
Test plan
=========

Titania-CMS is verified at two levels. The block-level testbench drives ``tcms_top`` through its ports only and checks every counter, report, drained image and register against a reference model written from the interface specification. The unit and core testbenches drive single units and the update core at their own ports and reach internal corners faster than the top level can. Every test is a line of ``dv/tests.list``, and ``make test`` runs them all in the simulator.

The plan is black-box. Each feature below names the tests that exercise it and the cover point that shows the stimulus reached it. The cover points are SVA ``cover property`` statements in ``dv/cover/tcms_cover_points.sv``. Module ``tcms_cover_points`` is bound to ``tcms_top`` and sees only its ports. It decodes the APB transfers and keeps shadows of the registers it needs (``CTRL``, ``MODE.BYTE``, ``DRAIN_BASE``). Module ``tcms_cover_ram`` is bound to the RAM wrapper ``tcms_ram_1r1w``, which the interface specification names as an observation point. Neither module reads a signal inside the design. ``make coverage`` counts the cover points in Verilator and fails when one of them is never hit (see the coverage document).

A cover point states what was seen at the ports, which is not always the internal event itself. Where a cover point is only a port-level sign of the event, the table says so.

Updates
=======

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - One lane with random gaps, counters checked through the drained image
     - ``top_smoke``, ``top_smoke_small``
     - ``DrainStart_C``
   * - Both lanes accepted in one cycle with different keys, lane 0 applied first
     - ``top_gaps_backpressure``, ``top_partial_collision``, ``top_random_mix``
     - ``LanesDistinctKeys_C``
   * - Both lanes carry the same key in one cycle (identical index tuple)
     - ``top_same_keys``, ``core_same_tuple``
     - ``LanesEqualKeys_C``
   * - Lane 1 accepted while lane 0 is idle
     - ``top_gaps_backpressure``, ``top_swap_in_flight``
     - ``LaneOneAlone_C``
   * - A partial collision with a write landing that cycle (keys that share the index of one row)
     - ``top_partial_collision``, ``core_dependences``, ``core_pair_word``
     - ``RamReadAfterWrite_C`` (a RAM word read in the cycle after it was written)
   * - ``s_axis_tready_o`` low while a lane is valid
     - most block-level tests
     - ``InputStall_C``, ``InputStallEnabled_C`` (enabled and after the clear)
   * - Weight 0 in byte mode
     - ``top_weight_zero``
     - ``ByteWeightZero_C``
   * - Weight 65,535 in byte mode, saturation reached through folded weights
     - ``top_saturation``, ``core_fold_max_weight``, ``core_saturation``
     - ``ByteWeightMax_C``, ``DrainSaturatedCounter_C``
   * - Key mask with cleared bits, keys that merge after the mask
     - ``top_gaps_backpressure``, ``top_cfg_marker``
     - ``KeyMaskPartial_C``

Reports
=======

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - Report backpressure from the sink
     - ``top_gaps_backpressure``, ``top_cfg_marker``
     - ``ReportBackpressure_C``
   * - The report queue fills and the intake stalls
     - ``top_gaps_backpressure``, ``top_random_mix``
     - ``ReportBackpressureStall_C`` (a held report while a valid lane is not ready)
   * - More than 64 reports in one epoch, filter evictions
     - ``top_filter_full``, ``top_irq``
     - ``ReportsBeyondFilter_C``, ``FilterEvictSeen_C``, ``EvictionsCounted_C``
   * - Reports carry the epoch in which their update counted
     - ``top_swap_in_flight``, ``top_cfg_marker``
     - ``ReportLaterEpoch_C``

Epochs and swaps
================

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - Swap by ``CMD.SWAP``
     - most block-level tests
     - ``SwapCommand_C``
   * - A swap marker taken at full input rate, between an update's read and its write
     - ``top_swap_in_flight``, ``top_swap_stall``, ``core_copy_flip``
     - ``SwapUnderTraffic_C`` (a one-cycle stall between accepted cycles after a request)
   * - Swap by the external tick
     - ``top_cfg_marker``, ``top_swap_sources``, ``top_irq``, ``top_cfg_split_apply``
     - ``TickRequest_C``
   * - Swap by the epoch timer
     - ``top_swap_sources``, ``top_idle``, ``top_timer_period``
     - ``TimerDrain_C`` (a drain with no command or tick since the last one)
   * - Timer markers follow ``PERIOD`` exactly, a write below the range counts the lower limit, a command marker restarts the count, and no timer swap comes while ``CTRL.ENABLE`` or ``CTRL.TIMER_EN`` is 0
     - ``top_timer_period``
     - ``TimerDrain_C``, ``PeriodBelowRange_C``, ``PeriodAboveRange_C``
   * - Requests from all three sources aimed at one cycle
     - ``top_swap_sources``
     - ``RequestsTogether_C`` (a command within four cycles of a tick, timer on)
   * - A request while a swap is in progress is held and counted
     - ``top_swap_sources``, ``top_irq``, ``top_swap_held``
     - ``SwapWhileDraining_C``, ``StatusBusyDraining_C``, ``StatusHeld_C``, ``SwapHeldSeen_C``, ``HeldSwapsCounted_C``
   * - A held swap, with one lane at full rate, starts in the cycle after the last write response, ``STATUS.HELD`` falls, and ``HELD_SWAPS`` is cleared while a swap is held
     - ``top_swap_held``
     - ``StatusHeld_C``, ``HeldSwapsCounted_C`` (the test checks the cycle of the marker itself)
   * - Pending configuration applied at the marker, a write in the marker cycle
     - ``top_cfg_marker``
     - ``ApplyCommand_C``, ``StatusApplyPending_C``
   * - Two key-mask words written before a swap without ``CMD.APPLY`` (by command, tick and timer), the other two and ``CMD.APPLY`` after it, so the next epoch runs on the old set and the one after on the new set
     - ``top_cfg_split_apply``, ``top_cfg_split_apply_small``
     - ``KeyMaskPartial_C``, ``ApplyCommand_C``, ``StatusApplyPending_C``

Drain
=====

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - Address and data backpressure, random response latency
     - ``top_gaps_backpressure``, ``top_slverr_reset``, ``drain_large``
     - ``AddressBackpressure_C``, ``DataBackpressure_C``
   * - An address accepted while the data of an earlier burst is still open
     - ``top_smoke`` and most block-level tests
     - ``AddressAheadOfData_C``
   * - Write data of a burst accepted before its address, from a slave that raises ``AWREADY`` only once the data is offered
     - ``top_axi_aw_waits_for_w``
     - ``DataAheadOfAddress_C``
   * - Eight bursts outstanding
     - ``top_drain_cycles``, ``top_swap_sources``
     - ``BurstsOutstandingMax_C``
   * - Image base above 4 GiB
     - ``top_slverr_reset``
     - ``DrainHighBase_C``
   * - SLVERR mid-drain, ``STATUS.IMAGE_BAD`` and ``DRAIN_ERRORS``
     - ``top_slverr_reset``, ``top_irq``
     - ``SlaveError_C``, ``StatusImageBad_C``, ``DrainErrorsCounted_C``

Registers and interrupt
=======================

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - Unmapped addresses complete with ``pslverr_o`` and read 0
     - ``top_apb_regs``
     - ``UnmappedRead_C``, ``UnmappedWrite_C``
   * - Writes to read-only registers, a read of ``CMD``, address bits ``[1:0]`` ignored
     - ``top_apb_regs``
     - ``ReadOnlyWrite_C``, ``CommandRead_C``, ``UnalignedAddress_C``
   * - ``PERIOD`` stores the nearest limit
     - ``top_apb_regs``
     - ``PeriodBelowRange_C``, ``PeriodAboveRange_C``
   * - RC counters read and cleared, also in a cycle in which they count
     - ``top_apb_regs``, most block-level tests
     - ``CounterReadNonZero_C``, ``CounterClear_C``, ``CounterClearWhileCounting_C``
   * - ``INT_STATUS`` cleared by W1C, ``irq_o`` raised through ``INT_ENABLE``
     - ``top_irq``, ``top_filter_full``, ``top_irq_rules``
     - ``IntStatusClear_C``, ``InterruptRaised_C``
   * - ``irq_o`` follows ``INT_ENABLE`` over bits that are already set, and writes of clear bits, zeros or bits above the field change nothing
     - ``top_irq_rules``
     - ``IntStatusClear_C``, ``InterruptRaised_C``
   * - A W1C of ``INT_STATUS`` and a clear of ``DRAIN_ERRORS`` in the cycle of the last, failing write response, and the first failing address kept while ``DRAIN_ERR`` stays set
     - ``top_irq_rules``
     - ``SlaveError_C``, ``IntStatusClear_C`` (the test checks that the write and the response fall in one cycle)
   * - ``STATUS.IDLE`` after traffic
     - most block-level tests
     - ``StatusIdle_C``

Reset
=====

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Feature or corner case
     - Tests
     - Cover points
   * - Memory clear after reset, ``STATUS.CLEARING``
     - every block-level test, ``top_reset_traffic``
     - ``RamClear_C``, ``StatusClearing_C``
   * - Reset during a drain with traffic running
     - ``top_slverr_reset``
     - ``ResetDuringDrain_C``, ``ResetDuringTraffic_C``
   * - Reset alone in mid-traffic
     - ``top_reset_traffic``, ``core_reset_mid``
     - ``ResetDuringTraffic_C``
   * - An APB transfer whose setup phase falls in the first cycle after reset
     - ``top_reset_traffic``, ``top_apb_regs``
     - ``ApbFirstCycle_C``
   * - No RAM access and no pipeline register or clock-gate enable while ``rst_ni`` is held low with the clock running, from power-up with every valid, select and tick input low, in mid-traffic during a drain with reports queued, and with updates offered on every lane, APB writes and reads, tick edges and every ready high. No update or register transfer is accepted in reset, and the clear runs after the release.
     - ``top_reset_hold``, ``top_reset_hold_small``
     - None (the enable counts are the result)

In ``top_reset_hold`` the probes bound to the RAM wrappers, ``tcms_pipe_reg`` and ``tcms_clock_gate`` count every enable, and the test takes their counts when it drives ``rst_ni`` low just after an edge and again just after the last edge of the hold, so the difference holds exactly the edges at which ``rst_ni`` is low. The test fails on any such enable, or when no clock-gate probe is bound, and gives the enables of each kind per edge.

Resets, drain handshakes and stream rules
=========================================

The ``top_rst_*``, ``top_axi_*``, ``top_upd_*`` and ``top_axis_*`` tests aim at the reset rules, the drain master's port rules and the update corners that the tests above reach only in passing. They add no cover points, so the table names tests only. In every reset of these tests the outputs that must be low in reset, and ``prdata_o``, are checked 50 ps after ``rst_ni`` falls, before any clock edge, and at every falling clock edge while it stays low.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Feature or corner case
     - Tests
   * - Resets shorter than a cycle and of one to three cycles in mid-traffic, while reports are held and the intake stalls, in a drain, and with a held swap and a pending ``CMD.APPLY``. In the first cycle after each: a register access, offered updates, a ready sink and a tick edge. Every register reads its reset value after the clear.
     - ``top_rst_traffic_pulses``, ``top_rst_traffic_pulses_small``
   * - Reset in a drain with the address stalled, with the data stalled in mid-burst, with eight bursts waiting for responses, with a held swap after an error response, and in the cycle after the last response while a held swap is due. No address or data follows the reset, and the next drain is whole.
     - ``top_rst_drain_points``, ``top_rst_drain_points_small``
   * - Resets early, in the middle and near the end of the memory clear, with ``CTRL.ENABLE`` written in the first cycle after reset. ``s_axis_tready_o`` stays low while ``STATUS.CLEARING`` reads 1, and a swap held in the clear is dropped by the reset.
     - ``top_rst_clear_restart``, ``top_rst_clear_restart_small``
   * - A tick that is already high when ``CTRL.TICK_EN`` is set, that is high across a reset or that rises during a reset makes no swap, with ``CTRL.TICK_EN`` set in the first cycle after the reset, and the next rising edge makes exactly one (listed as a known issue)
     - ``top_rst_tick_levels``
   * - Every address and every data beat held one cycle, responses in the cycle after the last beat and after 3,000 cycles, the first response held 20,000 cycles, an image across a 4 GiB line and one that ends at the top of the address space, ``DRAIN_BASE`` written in mid-drain
     - ``top_axi_backpressure``
   * - A slave that raises ``AWREADY`` only once the burst's ``WVALID`` is high, which AXI4 allows, then a reset to recover if the drain stalls (listed as a known issue)
     - ``top_axi_aw_waits_for_w``
   * - SLVERR on the last burst answered late, DECERR on the first and EXOKAY in mid-drain, every burst failing, ``STATUS.IMAGE_BAD`` read in mid-drain, then reset under traffic
     - ``top_axi_responses``, ``top_axi_responses_small``
   * - Drains of empty and sparse epochs: every burst is written, and the RAM writes of zero during the drain are no more than the nonzero counters of the drained copy
     - ``top_axi_zero_regions``, ``top_axi_zero_regions_small``
   * - Weights of 65,535 folded on one key up to just below 2^32-1, through it with a marker in the stream, and exactly onto it (65,537 x 65,535), with partial collisions
     - ``top_upd_fold_saturation``, ``top_upd_fold_saturation_small``
   * - Both lanes carry one key, and lane 1 a key that shares one row, at full rate in byte mode while markers are taken, then a reset shorter than a cycle while they stream
     - ``top_upd_marker_fold``, ``top_upd_marker_fold_small``
   * - Random lane data while ``TVALID`` is low, valid held 2,000 cycles without ready, each lane alone, every report held one cycle by the sink, and a reset in that traffic
     - ``top_axis_rules``, ``top_axis_rules_small``

The AXI4 memory model asserts that the address and data of a burst stay stable until their handshakes, that every burst has the fixed fields and a 256-byte aligned address, that ``WLAST`` marks exactly the 16th beat, that no beat follows it, and that all strobes are set. The report sink asserts that a report stays valid and stable until its transfer and is never unknown.

Reports and epoch configuration
===============================

The ``top_rep_*`` tests aim at rules of the interface specification that the tests above reach only by chance. They add no cover points, so the table names tests only.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Feature or corner case
     - Tests
   * - Both lanes carry one masked key in a cycle and the threshold is reached by lane 0 or by lane 1, exactly, in packet and byte mode, and threshold 0
     - ``top_rep_threshold_exact``
   * - Thresholds of 2^32-1 (landed on exactly), 0x80000001 and 0xFFFFFFFE (reached by saturation)
     - ``top_rep_threshold_limits``
   * - The filter at exactly 64 keys, the 65th key, evictions and hits of one entry on both lanes in one cycle, the filter emptied at a marker, hot keys across markers
     - ``top_rep_filter_boundary``, ``top_rep_marker_same_key``
   * - Distinct keys that share one index tuple (constructed by elimination over the row hashes), reported and filtered as distinct keys
     - ``top_rep_tuple_alias``
   * - ``CMD.APPLY`` during the clear, while enabled and empty, while disabled during a drain, while a swap is held, with updates offered at a disabled intake, after weight-0 updates only, and writes after ``CMD.APPLY``
     - ``top_rep_apply_rules``, ``top_rep_apply_held``, ``top_rep_apply_offered``, ``top_rep_apply_weight_zero``
   * - ``CMD.APPLY`` at once while an earlier ``CMD.APPLY`` is pending, while reports wait at a held sink, and in the cycle of the last write response or one cycle later
     - ``top_rep_apply_rearm``, ``top_rep_apply_rearm_clear``, ``top_rep_apply_reports_held``, ``top_rep_apply_drain_end``, ``top_rep_apply_drain_end_next``
   * - All sixteen combinations of set and cleared key-mask words, and each row seed alone, changed at a marker under traffic
     - ``top_rep_mask_words``, ``top_rep_seed_rows``
   * - Requests while a marker waits behind full queues merge into its swap, a drain that ends with reports of its epoch held
     - ``top_rep_marker_wait_merge``, ``top_rep_swap_busy_reports``
   * - Report backpressure across markers, old-epoch reports first
     - ``top_rep_report_backpressure``
   * - A held request, and one filter eviction, in the cycle of a W1C of the interrupt bit and of a clear of the counter, swept over the cycles around the event. The bit must stay set one cycle later than the count does.
     - ``top_rep_held_race``, ``top_rep_evict_race``
   * - A request merging into a held swap sets ``INT_STATUS.SWAP_HELD`` again after it was cleared
     - ``top_rep_merge_interrupt``
   * - ``FOLDS`` is 0 for updates sent one at a time and for distinct index tuples, ``STATUS`` in the clear, in a drain, after it and with updates offered at a disabled intake
     - ``top_rep_folds_status``
   * - Random rounds with key pools around the filter size, aliased keys, pairs in one cycle, sink holds and new sets at once or at a marker
     - ``top_rep_random_*``

Registers, epochs and meeting requests
======================================

The ``top_rules_*`` tests aim at rules of the sections "Registers", "Epochs" and "Where requests meet" of the Titania-CMS interface that the tests above do not check directly. Like the ``top_rep_*`` tests, they add no cover points.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Feature or corner case
     - Tests
   * - The timer keeps its count while ``CTRL.TIMER_EN`` or ``CTRL.ENABLE`` is 0, a lower ``PERIOD`` applies to the running count, and a count already past it raises a request as soon as the timer runs again
     - ``top_rules_timer_hold``
   * - A drain that outlasts two timer periods holds two timer requests, starts one swap in the cycle after its last write response, and the next timer marker follows a full period later
     - ``top_rules_timer_held``
   * - Tick edges with ``CTRL.TICK_EN`` at 0, ``CTRL.TICK_EN`` set under a high tick, a tick held high through a whole drain, and pulses of the minimum width during a drain, each held and counted
     - ``top_rules_tick_edges``
   * - A command in the first cycle after reset and a tick edge during the clear are held and counted, and one swap follows the clear, with the block disabled or with updates waiting through the clear
     - ``top_rules_held_in_clear``, ``top_rules_held_in_clear_lanes`` and their small-build lines
   * - EXOKAY, SLVERR and DECERR responses count as errors, ``STATUS.IMAGE_BAD`` and ``LAST_EPOCH`` keep the last finished drain while the next one runs, the first failing address is kept while ``INT_STATUS.DRAIN_ERR`` is set and captured again above 4 GiB after its clear, and a ``DRAIN_BASE`` write during a drain moves only the next image
     - ``top_rules_drain_responses``
   * - ``UPDATES`` cleared in a cycle in which every lane is accepted, ``STALL_CYCLES`` cleared in a stalled cycle, and ``REPORTS`` and ``STATUS.IDLE`` while a report waits for ``m_axis_tready_i``
     - ``top_rules_counter_clears``, ``top_rules_counter_clears_small``
   * - ``CMD.SWAP`` and a tick edge whose requests fall in one cycle count once in ``HELD_SWAPS``, during a drain and while a swap is held, and twice when they are one cycle apart
     - ``top_rules_held_sources_once``
   * - ``SEED1``, ``KEY_MASK2`` and ``MODE`` written in the cycle a marker takes an armed set wait for the next ``CMD.APPLY``, and ``CMD.SWAP`` with ``CMD.APPLY`` in one write applies the set at that swap
     - ``top_rules_marker_pending``
   * - Hits do not renew a filter entry, so the 65th key replaces the first key entered, also when a lane hits the replaced key in the same cycle
     - ``top_rules_filter_oldest``, ``top_rules_filter_oldest_small``

Register block and epoch manager
================================

The ``regs_*`` and ``epoch_*`` tests drive ``tcms_regs`` and ``tcms_epoch`` at their own ports and compare every output in every cycle with models of the register map and of the swap rules, written from the interface specification. The testbench plays the intake, the core and the drain around the unit. Like the ``top_rep_*`` tests they add no cover points, because the cover points are bound to ``tcms_top``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Feature or corner case
     - Tests
   * - The reset value of every register, a read in the first cycle after reset, and a write in the first cycle after a reset asserted between clock edges during a transfer
     - ``regs_large``, ``regs_small``
   * - Every register read and written with its access type, every unmapped word with ``pslverr_o``, address bits ``[1:0]`` ignored, ``prdata_o`` at 0 outside read access phases, and ``PERIOD`` at both limits and beyond them
     - ``regs_large``, ``regs_small``
   * - The pending set applied at a marker after ``CMD.APPLY`` and kept without it, applied at once while disabled, idle and uncounted, kept pending after a counted update or while busy, an immediate ``CMD.APPLY`` that clears an earlier pending one, and a pending write or ``CMD.APPLY`` in the marker cycle
     - ``regs_large``, ``regs_small``
   * - Each interrupt bit raised by its event and masked by ``INT_ENABLE``, writes of zeros, other bits and bits above the field, a W1C in the cycle of a new event, and the first failing address kept while ``DRAIN_ERR`` is set, also for an error in the cycle of its clear
     - ``regs_large``, ``regs_small``
   * - RC counters cleared by any write, also in a counting cycle, and wrapping past 2^32-1. The counter register is forced to 2^32-2 first, because counting that far takes too long.
     - ``regs_large``, ``regs_small``
   * - A swap requested by the command in the next cycle, by the tick three cycles after its edge and by the timer, and all three in one cycle making one swap
     - ``epoch_sources``
   * - Requests at a waiting marker merge uncounted, requests during a swap or the clear are held and counted once per cycle, a held swap is requested in the cycle after the swap ends, a request in its last cycle starts a swap at once, a request in the marker cycle is held, and a reset falls in a swap with one held
     - ``epoch_held``
   * - ``PERIOD`` lowered to the running count, below it and just above it, also while the timer is paused, and raised above it, with the count held while ``CTRL.ENABLE`` or ``CTRL.TIMER_EN`` is 0
     - ``epoch_period``
   * - The timer at the upper limit of ``PERIOD`` (20,000,000 cycles) requests its marker exactly 20,000,001 cycles after the marker that restarted it, and never earlier
     - ``epoch_period_max``
   * - Random requests from every source, waiting markers, drains of random length and markers that pass the reporter after the drain, with quiet stretches in which the timer fires
     - ``epoch_random``, ``epoch_random_small``
   * - ``STATUS.SWAP_BUSY`` in the cycle in which the marker is taken
     - ``epoch_busy_marker``

Design review cases
===================

The ``top_review_*`` tests and the drain tests below reproduce the failing cases of the RTL review, listed in the design review under Review of the RTL. They add no cover points.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Feature or corner case
     - Tests
   * - ``epoch_tick_i`` high through a reset with ``CTRL.TICK_EN`` set in the first transfer after it, then a real edge, then an edge during the clear
     - ``top_review_tick_reset``, ``top_review_tick_reset_small``
   * - ``STATUS`` read in the cycle a marker is taken, and in the cycles after it
     - ``top_review_status_marker``, ``top_review_status_marker_small``
   * - A memory slave that raises ``AWREADY`` only once the burst's data is offered, in the drain unit testbench
     - ``drain_large_aw_waits_for_w``, ``drain_small_aw_waits_for_w``

Random stress
=============

The ``top_stress_*`` tests run the stress test of the block-level testbench on fixed seeds of both builds. Each run mixes at once what the other tests exercise a few features at a time:

* both lanes with bursts and gaps, hot, Zipf and uniform keys, pairs of equal keys, and weights over the full 16-bit range in packet and byte mode;
* one epoch in which a hot key at weight 65,535 saturates its counters through folded updates, with a threshold of 2^32-1;
* report backpressure, memory latency, address, data and response backpressure, and error responses in mid-drain;
* register traffic as software does it (pending configuration, ``CMD.SWAP`` and ``CMD.APPLY``, interrupt enable and clear, counter clears, drain base, period, enable and tick enable, unmapped addresses);
* swaps from the command, the tick and the timer, requests aimed at one cycle, and requests during a drain that are held and merged;
* resets of random length in mid-traffic and in mid-drain, with a register read, offered updates, a ready report sink and a tick edge in the first cycle after reset, and requests during the clear.

Drained images, reports and estimates are compared with the reference model, with the count-min bounds on every drained epoch. Registers whose value the specification fixes at any time are compared whenever they are read. Counters that depend on internal timing are compared once the block is quiet.

The testbench places a marker at the first cycle with ``s_axis_tready_o`` low once the swap is due. While the intake queues are full, the block may take the marker later in the same run of low cycles. The update order is the same either way, but the outcome of a request or a configuration write in that run is not. The stress test therefore issues no request, configuration write or interrupt clear until ready rises again, and it lets the lanes run dry around each timer request. While the block is disabled, a swap that falls due cannot be seen on ready, so its marker is placed at the first address of its drain. This is exact because no update is accepted meanwhile.

``top_stress_short_reset`` is the reduced case of a reset that is low across one clock edge while updates stream in.

Test enable
===========

``top_scan_enable`` and ``top_scan_enable_small`` hold ``test_en_i`` high from the first reset on and run the random rounds of ``top_random_mix`` (gaps, report backpressure, memory latency and errors, configuration changes, swaps and drains). Every drained image, report and estimate is compared with the reference model, as in the other tests. The probe bound to ``tcms_clock_gate`` also counts the cycles in which each gate sees its test enable high, and the test fails unless every gate saw it in every cycle. Every other test holds ``test_en_i`` low, and ``top_idle`` counts a high test enable at any gate as a gate enable. Like the ``top_rep_*`` tests, these add no cover points.

Measured figures
================

The figures of the interface specification (updates per cycle, write enables per update, idle, drain cycles and swap stall) are measured by ``top_throughput_uniform``, ``top_throughput_zipf`` and their small-build lines, ``top_idle``, ``top_drain_cycles`` and ``top_swap_stall``. Each test prints its figure and its limit and fails when the limit is missed. These tests need no cover point, because the figure itself is the result.

=========================
Titania-CMS design guide
=========================

Titania-CMS is a count-min sketch with conservative update, built as one in-order pipeline on one clock. Updates enter at the intake, are hashed to one counter index per row, and pass a hazard scoreboard that issues up to one update per lane and cycle to the counter banks. The update engine forms the minimum across rows, raises the counters and returns each update's estimate to the heavy-hitter reporter in acceptance order. Every bank holds its counters twice, in two RAM wrappers, so one copy counts the current epoch while the epoch manager and the drain write the other copy to memory and clear it. A small write-back cache in front of every bank keeps the writes of hot counters out of the RAM tiles. The behaviour at the ports is specified in the Titania-CMS interface. This guide describes how the RTL in ``rtl/`` produces it.

The units and their module names are shown below. All of them are instantiated in ``tcms_top``, and only the core contains further units. ::

             s_axis                                       epoch_tick_i
               |                                               |
               v                                               v
          +-------------+      marker request, take     +------------+
      +---| tcms_intake |<----------------------------->| tcms_epoch |<----------------+
      |   | tcms_skid   |                               +------------+                 |
      |   | key FIFO    |                                 ^        |                   |
      |   +-------------+                      flush done |        | drain             |
      |         |                                         |        | start             |
      |         v                                         |        v                   |
      |   +-------------+                                 |  +------------+            |
      |   | tcms_hash   |                                 |  | tcms_drain |--> m_axi   |
      |   +-------------+                                 |  +------------+            |
      |         |                                         |        |                   |
      |         v                                         |        | read,             |
      |   +------------------------------------------+    |        | clear,            |
      |   | tcms_core                                |----+        | touched           |
      |   |   tcms_scoreboard (issue queue, window,  |             |                   |
      |   |     tcms_sb_tags, tcms_sb_match,         |<------------+                   |
      |   |     tcms_sb_issue)                       |                                 |
      |   |   tcms_bank_ctrl (tcms_bank per row and  |                                 |
      |   |     bank, cache ways, 2 x tcms_ram_1r1w) |                                 |
      |   |   tcms_update (A, B, C, H1, H2)          |                                 |
      |   +------------------------------------------+                                 |
      |         | results          ^ credits                                           |
      |         v                  |                                                   |
      |   +------------------------------------------+        marker seen              |
      +-->| tcms_reporter                            |---------------------------------+
     keys +------------------------------------------+
                    |
                    v
                  m_axis

      APB <--> tcms_regs --> configuration and control of the units, status, irq_o

Ports between units
===================

The units exchange the records of ``tcms_pkg`` over these signals of ``tcms_top``.

.. list-table::
   :header-rows: 1
   :widths: 26 18 18 38

   * - Signal
     - From
     - To
     - Content
   * - ``intake_beat`` (``intake_beat_t``)
     - ``tcms_intake``
     - ``tcms_hash``
     - One cycle's accepted updates, packed from slot 0, or a marker
   * - ``hash_beat`` (``hash_beat_t``)
     - ``tcms_hash``
     - ``tcms_core``
     - Index tuple and weight per slot, or a marker
   * - ``iq_free``
     - ``tcms_core``
     - ``tcms_intake``
     - Free entries of the issue queue
   * - ``key_head``, ``key_valid``, ``key_pop``
     - ``tcms_intake``
     - ``tcms_reporter``
     - Two heads of the key FIFO and their pops
   * - ``result`` (``result_t``)
     - ``tcms_core``
     - ``tcms_reporter``
     - Marker, valid and estimate per slot at C
   * - ``credit_return``
     - ``tcms_reporter``
     - ``tcms_core``
     - Report credits returned this cycle, at most one per slot
   * - ``marker_req``, ``marker_take``
     - ``tcms_epoch``, ``tcms_intake``
     - each other
     - Marker request and the cycle the intake takes it
   * - ``flush_done``
     - ``tcms_core``
     - ``tcms_epoch``
     - Old-copy lines are written back and invalidated
   * - ``drain_start``, ``drain_done``
     - ``tcms_epoch``, ``tcms_drain``
     - each other
     - Start of the drain and its last write response
   * - ``marker_seen``
     - ``tcms_reporter``
     - ``tcms_epoch``
     - The marker has passed the reporter's decide stage
   * - ``drain_rd``, ``drain_rdata``, ``drain_wr``
     - ``tcms_drain``
     - ``tcms_core``
     - Read of one bank group at one pair word of the shadow copy, and the zero write-back under a half mask
   * - ``touched``, ``touch_clr*``
     - ``tcms_core``, ``tcms_drain``
     - each other
     - Touched bit per row and burst region of the shadow copy, and its clear
   * - ``epoch_cfg``, ``cfg_load``
     - ``tcms_regs``
     - intake, hash, reporter
     - Staged configuration in use, and its immediate load
   * - ``clearing``
     - ``tcms_core``
     - intake, epoch, registers
     - The post-reset clear is running
   * - ``epoch``, ``active_copy``, event counts
     - several
     - ``tcms_regs``
     - Status and the counter increments of the register block

Builds
======

A build is selected by its file list, which compiles one file of the package ``tcms_cfg_pkg`` (``rtl/tcms_cfg_pkg_large.sv``, ``rtl/tcms_cfg_pkg_small.sv`` or ``rtl/tcms_cfg_pkg_formal.sv``) ahead of the common package and the units. Every width, depth and struct is derived from it, so all builds share one RTL source. Lanes, rows and counters per row are listed in the Titania-CMS interface, section "Builds". The remaining parameters are these:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Formal
   * - Banks per row (``BanksPerRow``)
     - 16
     - 4
     - 4
   * - Counters per bank (``BankWords``)
     - 1,024
     - 2,048
     - 2
   * - Cache ways per bank (``CacheWays``)
     - 4
     - 4
     - 1
   * - Key width (``KeyWidth``)
     - 128
     - 128
     - 8
   * - Counter width (``CounterWidth``)
     - 32
     - 32
     - 8
   * - Weight width (``WeightWidth``)
     - 16
     - 16
     - 3
   * - Issue queue (``IssueQueueDepth``)
     - 16
     - 16
     - 4
   * - Key FIFO (``KeyFifoDepth``)
     - 32
     - 32
     - 32
   * - Report FIFO and credits (``ReportFifoDepth``)
     - 32
     - 32
     - 8
   * - Filter entries (``FilterEntries``)
     - interface
     - interface
     - 4
   * - Beats per burst (``BurstBeats``)
     - interface
     - interface
     - 2
   * - Outstanding bursts (``DrainOutstanding``)
     - interface
     - interface
     - 8
   * - Clear cycles (``ClearWords``)
     - 128
     - 128
     - 1
   * - Timer limits (``MinPeriod``, ``MaxPeriod``)
     - interface
     - interface
     - 16 and 64
   * - RAM wrappers (rows x banks x 2)
     - 128
     - 24
     - 16
   * - 128 x 64 tiles per wrapper
     - 4
     - 8
     - none (flops)
   * - 128 x 64 tiles of the report FIFO
     - 6
     - 6
     - none (flops)

A value marked "interface" is the one given in the Titania-CMS interface, sections "Reports", "Drain" and "Swap requests". Slots equal lanes (``NumSlots``). The scoreboard keeps a window of three entries per slot and matches the first two per slot (``WindowDepth`` and ``LookaheadDepth`` in ``tcms_sb_pkg``).

Update pipeline
===============

An update moves down the pipeline in a slot. Slot 0 always holds the older update, so slot order is acceptance order at every stage. No stage below the intake can stall. The intake admits an update only when the issue queue has room for it and for everything already between the intake and the queue, and the scoreboard holds updates at its head instead of stalling the stages behind it.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 50

   * - Stage
     - Cycle
     - Register (module)
     - Work
   * - Intake
     - 0
     - none (``tcms_intake``)
     - Accept on every valid lane, mask the key, choose the weight, push the masked keys into the key FIFO, or take a marker instead
   * - Skid
     - 1
     - ``u_skid`` (``tcms_skid``)
     - Hold the cycle's pair or marker as one record
   * - Hash 1
     - 2
     - ``u_s1_beat`` (``tcms_hash``)
     - Reduce each key to the key term of every row
   * - Hash 2
     - 3
     - ``u_s2_beat`` (``tcms_hash``)
     - Add the seed term and push the tuples into the issue queue
   * - Queue
     - 4
     - ``u_queue`` (``tcms_fifo``)
     - Pop up to two entries into the window
   * - P
     - 5
     - window (``tcms_scoreboard``)
     - Look up the cache tags and match the lookahead entries against every in-flight update
   * - I
     - 6
     - ``u_match`` (``tcms_sb_match``)
     - Decide issue, fold or wait per slot, update tags, take credits
   * - R1
     - 7
     - ``u_issue`` (``tcms_sb_issue``)
     - Drive the RAM read of every row that misses and is not forwarded
   * - R2
     - 8
     - ``g_r2`` (``tcms_bank_ctrl``)
     - Select the RAM word half or the cache way per row, and the victim
   * - A
     - 9
     - ``u_a_issue``, ``u_a_read`` (``tcms_bank_ctrl``)
     - Forward, find the minimum and each row's difference from it
   * - B
     - 10
     - ``u_b_stage`` (``tcms_update``)
     - Raise the rows, form the estimate and the changed rows
   * - C
     - 11
     - ``u_c_commit`` (``tcms_update``)
     - Write the cache way or the RAM, write back a victim, send the result
   * - H1, H2
     - 12, 13
     - ``u_h1_history``, ``u_h2_history``
     - Hold the committed values as forward sources
   * - Reporter
     - 12, 13
     - ``u_lookup_reg``, ``u_decide_reg`` (``tcms_reporter``)
     - Compare with the filter, decide and insert, push the report
   * - Report
     - 14
     - ``u_report_fifo`` (``tcms_fifo_ram``)
     - Present the report word on ``m_axis``

The cycle column counts from acceptance for an update that waits nowhere. Such an update's report is valid on ``m_axis_tvalid_o`` 14 cycles after the cycle of acceptance.

Intake and skid
---------------

``tcms_intake`` shares one ready across the lanes. Ready needs ``CTRL.ENABLE``, a finished clear, no marker in this cycle, room in the key FIFO for one key per lane and room in the issue queue for the lanes plus the entries still in the skid and hash stages. Those entries are counted by a three-stage shift of entry counts (``stage_entries_q``) whose sum is kept in a register, so no adder sits in the ready path. The accepted lanes are packed from slot 0, so lane 1 alone travels in slot 0. Because room is reserved at acceptance, the skid buffer's output is never held and its skid entry stays empty. It acts as one pipeline register.

Hash
----

``tcms_hash`` computes only the index bits of each row's reflected CRC. The CRC is linear, so stage 1 reduces the key with a constant matrix per row, built at elaboration by the functions ``key_matrix`` and ``seed_matrix``. Stage 2 XORs a seed term per row, which is the index bits of the CRC of a zero key under that seed, with the final inversion folded in. The seed terms are loaded when the marker is in stage 1 or on an immediate load (``cfg_load``).

Issue queue, P and I
--------------------

The issue queue (``IssueQueueDepth`` entries, two pushes and two pops per cycle) feeds a window of ``WindowDepth`` registers. In P, the first ``LookaheadDepth`` window entries are looked up in the tags (``tcms_sb_tags``) and matched (``tcms_sb_match``) against the records issued in the four previous cycles, against the slots that issue in this cycle, and against the entry ahead. The match results are shifted by the number of entries taken and registered, so I works only on registered results. In I (``tcms_sb_issue``) the candidates are decided in order. Slot 1 issues only if slot 0 issues, a marker issues alone in slot 0, and every issued update, folded or not, takes one report credit. The decision is registered in ``issue_t`` and each issued update is kept as a ``record_t`` for four cycles. Together with the slots issuing in the same cycle, the records cover every update from R1 to C at the time a candidate issues.

R1 to C
-------

At R1 ``tcms_bank_ctrl`` routes each row's access to its bank. The bank of an index is its low ``BankWidth`` bits and the word is the rest, and two consecutive words share one 64-bit pair word of the RAM. A row that hits in the cache or is forwarded does not read the RAM. At R2 each bank returns the selected half of the RAM word or the cache way, and for an allocating row the victim's way data. In A (``tcms_update``) the forward select replaces the read value of each forwarded row. All ordered differences of the rows (twelve for four rows) are formed in parallel, their borrows select the minimum one-hot (the lower row wins a tie), and each row's difference is saturated to ``DiffWidth`` bits. In B the counters become ``sat(min + W)`` where a row's difference is below ``W``, and the estimate is ``sat(base + prefix)``. A row is marked changed only if it is raised, the update is not a fold and the counter is below its maximum. At C the record goes to the cache way, the RAM write port and the tags, and the estimate goes to the reporter. The committed values and victims then stay in H1 and H2 for two more cycles.

Hazards
=======

Bank conflicts
--------------

Every bank has one read and one write port per copy and every stage has a fixed place, so two updates issued in different cycles never meet on a port. Two updates issued in the same cycle must use different banks in every row. If slot 1 is not a fold and shares a bank with slot 0 in any row (``pair_bank``), slot 1 waits and becomes the next cycle's slot 0. The rule also covers cache hits, because each bank's ways are read through one select.

Folds and fold groups
---------------------

A candidate folds when the youngest older update that touches any of its counters has exactly the same index tuple and has not reached A. The target can be slot 0 of the same cycle, an update issued one cycle earlier, or one issued two cycles earlier. A fold into the slot ahead joins that slot's own target, so a group can grow across several cycles. A fold reads and writes no bank, is no forward source of its own and keeps its place in the pipeline to receive its estimate.

A target and its folds form a group. The group's total weight ``W`` is accumulated in the open group sums (``sum_q``) until the target reaches A, and the counters are raised with ``W``. Each member carries its ``prefix``, the weights of the target and of every member up to and including itself. Its estimate is ``sat(base + prefix)``, where ``base`` is the target's minimum, taken in B from the target's B, C or H1 register according to the fold distance. ``W`` is ``GroupWeightWidth`` (19) bits wide and the row difference ``DiffWidth`` (20) bits wide.

Partial dependences
-------------------

A candidate that shares a counter with an older in-flight update without folding must wait until that update issued at least two cycles before it. A partial dependence on slot 0 of the same cycle therefore costs two cycles, and one on the previous cycle costs one. A shared counter includes an older update's victim, because the victim's value is the counter's value until its write-back lands. A same-tuple match whose target has already entered A is an ordinary dependence and costs nothing.

Forwarding
----------

An update that issues two, three or four cycles after an older one that touched the same counter takes the older value at A from C, H1 or H2, selected per row by ``fwd_sel_t`` (stage, slot, and whether the victim value is meant). Only records of the active copy are forward sources. The sources hold the C-stage values of non-folded updates, so a group's value reaches younger updates through its target.

Tag correction in P
-------------------

P reads the tags as they stand at the start of the cycle, while I issues older updates in the same cycle. P therefore applies I's decisions to its lookup before the result is registered:

* A hit on a way that an issuing slot allocates in the same bank becomes a miss.
* A least recently used way that an issuing slot hits or allocates becomes busy.
* If an issuing slot hits the least recently used way, that way moves to the most recently used position, so the candidate takes the next-oldest way (``use_next``).
* A marker issuing in this cycle clears every hit and forward and blocks every valid line, because all of them hold the old copy from then on.

Ways targeted by the records of the four previous cycles are marked busy from the records directly.

Bank cache
==========

Each bank has ``CacheWays`` ways of one counter each. The tags, valid, dirty and copy bits and the replacement order are issue-time state in ``tcms_sb_tags``, and the data ways are ``tcms_pipe_reg`` registers in ``tcms_bank``. Replacement follows a pairwise age matrix per set.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case at I
     - Action
   * - Hit
     - The way is read at R2 and written at C. The RAM is not enabled. The line moves to the most recently used position.
   * - Miss, least recently used way free
     - The RAM is read, the way is allocated at issue and written at C, clean if the row did not change and dirty if it did. The new line keeps the least recently used position, so a one-off flow cannot push out hot counters.
   * - Miss, way busy or blocked
     - The update bypasses the cache and writes the RAM at C only if the row changed. It never evicts a more recently used line instead.

A way is busy while any update from R1 to C targets it. A line is blocked while it is valid and holds the copy that is no longer active. A dirty victim is read from its way at R2 and written back through the bank's RAM write port at the allocating update's C stage, which is free because the allocating update writes its way. The victim's way had no update in flight, so its data is final at R2.

Each line carries the copy bit of the epoch that allocated it. Lines of the other copy never hit and are never allocated. When the marker commits, the flush walks one way per cycle in all banks at once, writes every dirty old-copy line back into that copy and clears the valid bit of every old-copy line, which takes ``CacheWays`` cycles. The data ways are not cleared, because an allocating update always writes its way before the line can be read.

RAM wrapper and pair words
==========================

``tcms_ram_1r1w`` stores two counters in one 64-bit pair word with a write mask per half. Above 4,096 bits it is built from 128 x 64 register-file tiles (``fakeregfile_128x64``), and below that from flops. A tile cannot read and write the same word in one cycle, even when the write touches only the other half. Counters ``2k`` and ``2k+1`` of a bank share one tile word, so a read of one and a commit of the other on the same edge would return an undefined word.

Only one pair of accesses can meet that way: the read of an update at the end of R1 and the write of an older update at the end of C, which happens when the reader issues exactly four cycles after the writer. The scoreboard therefore holds a candidate for one cycle when its RAM read would meet a bypass write or a victim write-back of the same copy, bank and pair word issued four cycles before (``write_clash``, computed in P). A same-counter match at that distance is a forward, which skips the read. The drain reads a pair word once and writes it zero two cycles later, the flush writes only the copy that no update reads, and the clear runs alone, so none of them can meet a read either. The wrapper asserts that a read and a write of one pair word never fall in one cycle, and the tile model returns X for such a read.

Queue storage
=============

The queues of the block are placed as shown below. Widths are those of the large build.

.. list-table::
   :header-rows: 1
   :widths: 20 24 16 40

   * - Queue
     - Instance (module)
     - Entries x bits
     - Storage
   * - Issue queue
     - ``u_queue`` (``tcms_fifo``)
     - 16 x 73
     - Flops, one clock gate per entry
   * - Key FIFO
     - ``u_key_fifo`` (``tcms_fifo``)
     - 32 x 128
     - Flops, one clock gate per entry
   * - Report FIFO
     - ``u_report_fifo`` (``tcms_fifo_ram``)
     - 32 x 192
     - Six register-file tiles and a two-entry head buffer of gated flops
   * - Drain write FIFO
     - ``u_write_fifo`` (``tcms_fifo``)
     - 4 x 129
     - Flops, one clock gate per entry
   * - Intake skid buffer
     - ``u_skid`` (``tcms_skid``)
     - 2 x 291
     - Flops, one clock gate per register
   * - Report filter
     - ``g_entry`` (``tcms_reporter``)
     - 64 x 128
     - Flops

Key FIFO depth
--------------

The key FIFO holds each accepted key from its acceptance until the update's result leaves C, where the reporter pops it. Its depth is set to the most keys that the pipeline can hold at once, so the FIFO never needs the register-file tiles. At the start of any cycle, every held key belongs to an update in one of these places:

* the skid buffer or a hash stage, or the issue queue. The intake accepts only while the issue queue has room for the new updates and for every entry still in the skid and hash stages, so these places hold at most ``IssueQueueDepth`` updates together.
* the scoreboard window, which holds at most ``WindowDepth`` (``3 * NumSlots``) entries.
* one of the stages R1, R2, A, B and C, each of which holds at most ``NumSlots`` updates. No stage below I can stall, so an issued update reaches C exactly five cycles after its issue.

The bound is therefore ``IssueQueueDepth + WindowDepth + 5 * NumSlots``, which is 32 in the large build, 24 in the small build and 20 in the formal build. ``KeyFifoDepth`` is the next power of two, 32 in every build, and 32 x 128 bits is exactly the 4,096 bits that stay in flops. Markers take queue and window entries but no key, so they only lower the count. ``tcms_intake`` checks the bound in three ways: an elaboration check that ``KeyFifoDepth`` is at least the bound, ``KeyBound_A`` on the FIFO count, and ``KeyNeverLimits_A``, which asserts that whenever the issue queue has room, the key FIFO has room for both lanes. The key FIFO therefore never lowers ``s_axis_tready_o`` on its own.

Report FIFO in tiles
--------------------

The report FIFO cannot be sized down the same way, because its depth is also the number of report credits (see Reporter). A credit taken at I in cycle 6 is returned by the decide stage and can be taken again at I in cycle 15, so a credit serves one update every nine cycles. Sixteen credits would cap the large build at 16 updates in nine cycles (1.78 per cycle), below the rate that ``top_throughput_zipf`` measures with 32. At 32 x 192 bits the FIFO is past the flop limit, so ``tcms_fifo_ram`` keeps it in register-file tiles behind the queue RAM wrapper ``tcms_ram_1r1w_wide``.

The entries alternate between two banks by the low bit of their position, so the two reports of one cycle are written to different banks. Each bank is one ``tcms_ram_1r1w_wide`` of 16 words of 192 bits, which is three 128 x 64 tiles side by side with only 16 words of each used. The two oldest entries are held in a buffer of two flop entries, and ``m_axis_tdata_o`` is read from it.

* A push goes straight into the buffer when the RAM holds no older entry and the buffer has room at the end of the cycle. Otherwise it is written to its bank.
* The oldest RAM entry is read when the buffer will hold at most one entry at the end of the cycle. The word lands on the tile output one cycle later and is written into the buffer in that cycle, ahead of any push.

These two rules keep the oldest entry in the buffer whenever the FIFO is not empty (``HeadInBuffer_A``), so a report is valid on ``m_axis`` one cycle after its push and the stream can take one report per cycle, exactly as with a flop FIFO. A bank word is never read and written on one edge, because that would need 32 entries in the RAM while a read is landing. The tiles are enabled only while reports pass through the RAM, so they add no enable in an idle block. Note that reports held back by a low ``m_axis_tready_i`` still read the tiles and write the buffer when they leave, even if that is more than 32 cycles after the last acceptance. In the top-level testbench their reads and writes count toward the idle rule, but not toward the write enables per update, which count counter writes only.

The same module is used in the formal build, where the 8 x 192-bit report FIFO stays in flops below the limit (``UseTiles`` is 0).

Filter in flops
---------------

The report filter (``FilterEntries`` keys of 128 bits) stays in flops, although it holds 8,192 bits. Every candidate key is compared with all 64 entries in the lookup stage, so all entries must be readable in every cycle. A register-file tile returns one word per read port and cycle.

Clock gating of the queues
--------------------------

Every FIFO entry of ``tcms_fifo``, both data registers of ``tcms_skid``, and the head buffer and the flop words of ``tcms_fifo_ram`` and ``tcms_ram_1r1w_wide`` are clocked through their own ``tcms_clock_gate``. The gate's enable is the register's write enable, and the register still holds that enable itself (``tcms_pipe_reg``), so the function never depends on the gate. Each wrapper passes its ``test_en_i`` input to its gates. Pointers, counts and valid bits stay on the free-running clock. A queue entry therefore sees the clock only in the cycle it is written, which is once per update for the key FIFO and the issue queue.

Epochs
======

Swap requests
-------------

``tcms_epoch`` merges the timer, ``CMD.SWAP`` (registered once in ``tcms_regs``) and the rising edge of ``epoch_tick_i`` behind ``tcms_sync`` into one request per cycle. The synchronizer and the edge flop leave reset high, so a tick held high through reset is not taken for an edge. A request starts a swap unless a swap is in progress, the clear is running or a marker is already requested. A request that meets a swap in progress or the clear is held in ``held_q``, and a held swap starts as soon as the swap in progress ends. A swap is in progress, and ``STATUS.SWAP_BUSY`` reads 1, from the cycle in which the marker is accepted until both the drain's last response (``drain_done``) and the marker's passage through the reporter (``marker_seen``) have been seen.

The marker
----------

The intake takes a requested marker ahead of updates whenever the issue queue has room for it. The epoch number increments and the timer restarts in that cycle. The marker travels down the update pipeline as an entry of its own and, at each unit, separates the two epochs.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Place
     - Cycle
     - Effect
   * - Intake
     - 0
     - No update is accepted. Later updates use the staged configuration (mask and mode).
   * - Hash stage 1
     - 2
     - The seed terms are loaded.
   * - I
     - 6
     - The marker issues alone once the previous flush is done, and flips the active copy. Hits, forwards and folds stop at it.
   * - C
     - 11
     - All old-epoch updates have written. The flush starts in the next cycle.
   * - Reporter input
     - 11
     - The threshold is loaded from the staged configuration.
   * - Reporter decide
     - 13
     - The filter is emptied and the reporter's epoch number increments (``marker_seen``).
   * - Flush done
     - 12 + ``CacheWays``
     - The drain starts one cycle later.

Cycles count from the marker's acceptance, for a marker that waits nowhere.

Staged configuration
--------------------

``tcms_regs`` holds the pending registers and one staged set (``staged_q``), which is the configuration in use (``epoch_cfg``). When a marker is taken after ``CMD.APPLY``, the pending set is copied into the staged set in that cycle, and each unit loads its fields where the marker passes it, as listed above. The intake reads the mask and mode straight from the staged set, which is safe because no update is accepted in the marker's cycle. An immediate apply copies the set and raises ``cfg_load`` one cycle later for the hash and the reporter. It is allowed only while the block is disabled and idle and no update has been counted since the last marker (``counted_q``), so no update can see a half-loaded set.

Drain
-----

``tcms_drain`` walks the image in address order, one beat per cycle while its four-entry write FIFO has room. A beat is four consecutive counters from the four banks of one bank group. The two beats of a bank group that share a pair word are served by one read. The earlier beat reads the word, its second half is held per group (``hold_q``) until the later beat, and two cycles after the read zero is written back to every half that was nonzero. A region that no commit touched is sent as zero beats without a read or a clear.

Touched bits are kept per copy, per row and per burst region in ``tcms_bank_ctrl``. A commit sets the bit of each changed row's region in its own copy, and the drain clears the shadow copy's bit as it passes the region's last beat. At most ``DrainOutstanding`` bursts are outstanding, and a burst's data is sent once its address is on offer, without waiting for the address handshake, because an AXI4 slave may wait for ``WVALID`` before it raises ``AWREADY``. The data of the burst on offer can therefore complete before its address is taken, and the next burst's data then waits for its own address. The response channel is ready during the whole drain, and the drain ends with its last response.

Errors
------

A response other than OKAY does not stop the drain, so the shadow copy still ends all zero. Responses arrive in order because every burst uses ID 0, so the drain tracks each response's burst address by counting (``b_addr_q``) and reports it with the error event. ``tcms_regs`` counts the event, raises the interrupt bit and keeps the address only while ``INT_STATUS.DRAIN_ERR`` is clear.

Reporter
========

``tcms_reporter`` pops one key per valid result from the key FIFO and compares each estimate with the threshold of its epoch. Candidates pass two stages:

* In the lookup stage every candidate key is compared with all ``FilterEntries`` keys, with the keys in the decide stage and with the older slot.
* In the decide stage the slots are decided in order. A match on an entry written in the previous cycle or in this cycle is dropped, because it was compared with the entry's old key. The comparisons with the previous cycle's inserts (``inserted_q``) and with the older slot stand in for it. A key is reported and inserted if no live entry, recent insert or older reporting slot holds it.

The filter is a ring in insertion order. When it is full, the insert replaces the entry at the write pointer, which is the oldest, and the eviction is counted. Reports enter the report FIFO of ``ReportFifoDepth`` words, which the stream drains one word per cycle.

Reports are never dropped, because issue is paid for with credits. The scoreboard's credit counter starts at ``ReportFifoDepth`` and every issued update takes one. The reporter returns one credit for every decided update that does not report and one for every report that leaves the FIFO. It returns at most as many credits per cycle as there are slots, one cycle late, and keeps the rest pending.

Registers
=========

``tcms_regs`` implements the map of the Titania-CMS interface, section "Registers". Every APB transfer completes in its access phase. The pending registers feed the staged set described under Epochs, and the ``BUILD`` value is formed from the build's parameters, so a new build needs no change in this unit.

Reset and the post-reset clear
==============================

``rst_ni`` resets every control register asynchronously. Datapath registers are ``tcms_pipe_reg`` instances without reset, and each is qualified by state that is reset (a valid bit, a count or a tag). The cache tags reset invalid, so the data ways are never read before they are written.

The RAM tiles have no reset. After reset ``tcms_bank_ctrl`` sweeps one tile word per cycle for ``ClearWords`` cycles, writing zero to the full 64-bit word in every tile (or flop array) of both copies at once. The sweep flag (``sweep_q``) resets low and rises on the first rising edge of ``clk_i`` after ``rst_ni`` is released, so word 0 is cleared on the second edge. It cannot be set by reset, because the clear is a write enable of every tile and the block must not access its RAM while ``rst_ni`` is low (Titania-CMS interface, section "Reset"). ``clearing`` is set by reset and falls on the edge that clears the last word, so it is high for ``ClearWords + 1`` cycles after the release. It keeps the intake from accepting, the scoreboard from issuing and the epoch manager from starting a swap, while the registers answer.

Low power
=========

The RTL saves power with enables, and the wide register groups and the storage of the FIFOs and the skid buffer (see Queue storage) also run on gated clocks:

* Every datapath register is a ``tcms_pipe_reg`` whose ``en_i`` is high only for valid data.
* A cache hit reads a way register and a forwarded row reads nothing, so the RAM is read only by misses without a forward and by the drain.
* The RAM is written only for a changed row that bypasses the cache, a dirty victim, a dirty line at the flush, the drain's clear of nonzero halves and the post-reset clear.
* The drain reads each tile word once and skips untouched regions.
* Every RAM wrapper enable and ``tcms_pipe_reg`` enable is qualified by valid data, so none is raised once no update, swap or drain is left in the block. The epoch timer and the register counters are control registers and keep running. ``STATUS.IDLE`` reports this state, and it is formed in ``tcms_top``.

Clock gating
------------

Each wide register group is clocked through its own ``tcms_clock_gate``, which contains the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R``. Its latch follows the enable while the clock is low and holds it while the clock is high, and the clock passes only while the held enable is high. Narrow control registers (valid and marker bits, counts, pointers, the tag valid, dirty, copy and age bits) stay on ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 16 34 12 38

   * - Module
     - Gated registers
     - Gates, large build
     - Gate enable
   * - ``tcms_bank``
     - Each cache data way (``u_way``)
     - 256
     - The way's own write enable at C
   * - ``tcms_bank_ctrl``
     - R2 issue record (``u_issue``), and A issue record and read values (``u_a_issue``, ``u_a_read``), per slot
     - 4
     - Valid or marker entering the stage
   * - ``tcms_scoreboard``
     - Each window entry with its bank decode (``u_entry``, ``u_bank``)
     - 6
     - ``window_en`` of the entry
   * - ``tcms_sb_tags``
     - Tag words of all ways of one set
     - 64
     - An issuing writer allocates in that set
   * - ``tcms_sb_match``
     - Match result per candidate (``u_match``)
     - 2
     - ``match_valid_d`` of the candidate
   * - ``tcms_sb_issue``
     - Issue record per slot (``u_issue``), each group sum (``u_sum``) and each in-flight record (``u_record``)
     - 14
     - Issue or marker of the slot, ``sum_en``, and the writer flag of the record ahead
   * - ``tcms_update``
     - B (``u_b_stage``), C (``u_c_commit``, ``u_c_min``), H1 (``u_h1_history``, ``u_h1_min``) and H2 (``u_h2_history``), per slot
     - 8
     - Valid or marker into B and C, a committed update that is not a fold into H1, and H1 valid into H2
   * - ``tcms_hash``
     - Stage 1 and stage 2 beats, and the seed terms
     - 3
     - Any valid lane entering the stage, and the seed load
   * - ``tcms_reporter``
     - Each filter key (``u_key_reg``), and the lookup and decide records
     - 66
     - The entry's write, and any candidate entering the stage
   * - ``tcms_drain``
     - The second-beat buffer of each bank group (``u_hold``)
     - 4
     - The buffer's own load

Every gated register keeps its own enable (``if (en) q <= d``), and the enable of its gate is that enable or the OR of the enables of the registers it clocks. A gate therefore removes only edges on which its registers would hold anyway, so the function of the design never depends on the gate. When you add a register to a gated group, OR its enable into the gate's enable.

The test enable of every gate (``test_en_i``) comes from the port ``test_en_i`` of ``tcms_top``, through every unit and wrapper that holds a gate. Scan insertion raises it in shift mode, so the shift clock reaches the gated registers. Because every gated register still tests its own enable, the function is the same with the test enable high, which ``top_scan_enable`` and ``top_scan_enable_small`` check against the reference model.

The gated clocks are formed from ``clk_i`` by continuous logic only, so a gated register samples the value that a register on ``clk_i`` held before the edge. The simulation model (``rtl/model/ICGx1_ASAP7_75t_R.sv``) is a latch and an AND. The formal proofs read ``formal/ICGx1_ASAP7_75t_R.sv`` instead, which passes the clock through. That is sound because the proof engine clocks every register in every step and every gated register still tests its own enable.

Synthesis keeps the instantiated gates although the platform's list of cells not to use bars clock gates from its own mapping, and it times each gate's enable against the rising edge of ``clk_i`` (clock-gating setup check). The large build holds 427 gates in these groups and 55 in the queue storage, 482 in all after synthesis removes the intake skid register's gate, whose enable is constant 0 because nothing stalls the skid's output. Their enables meet the clock-gating check with margin (see "Clocking and timing"). ``top_idle`` holds ``test_en_i`` low and checks that no gate enable or test enable is high from 32 cycles after the last activity, beside the RAM and register enables.

Clocking and timing
===================

The block has one clock, ``clk_i``, and every register and tile uses its rising edge, directly or through a clock gate. The only asynchronous input besides the reset is ``epoch_tick_i``, which enters through ``tcms_sync`` and is a false path in ``syn/constraints.sdc``. The constraints set a 2,500 ps period and 500 ps of input and output delay.

A and B form the timing loop of the design. A dependent update forwards the C value of an older one into its own A, so A and B are the only stages between one update's result and the next dependent result. A register added inside A or B would lengthen the dependence distance, and the scoreboard would have to wait one more cycle on every partial dependence. Timing in this loop must therefore be fixed by restructuring the logic of A and B.

``make synth`` synthesizes the large build for ASAP7 at the slow corner. These figures are synthesis estimates before layout:

.. list-table::
   :header-rows: 1

   * - Figure
     - ``make synth``
   * - Cells
     - 273,231
   * - Flip-flops (with asynchronous reset)
     - 38,704 (7,665)
   * - Clock gates
     - 482
   * - Register-file tiles
     - 518 (512 counter tiles and 6 report FIFO tiles)
   * - Area, of which tiles, of which sequential cells
     - 179,960 µm², 142,547 µm², 11,969 µm²
   * - Worst slack, timed with an estimate of wires, clock tree and port buffers
     - 1,003 ps, from ``paddr_i`` (500 ps input delay) to ``prdata_o``
   * - Shortest period from that estimate, input and output delays left out
     - 1,103 ps, from the A-stage issue register to the B stage

Timed as written, without the buffering that layout adds, the worst net is a tile write mask in the bank controller, where the netlist drives each half's mask to 128 tile pins from one gate. Layout buffers such nets (see "make pnr" in the README).

Shared wrappers
===============

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Module
     - Parameters
     - Behaviour and users
   * - ``tcms_clock_gate``
     - none
     - Clock gate with enable ``en_i`` and test enable ``test_en_i``, mapped to ``ICGx1_ASAP7_75t_R``. Every gated register group and the queue storage.
   * - ``tcms_pipe_reg``
     - ``T``
     - Register with enable ``en_i`` and no reset. Every datapath register, the cache ways, the filter keys and the FIFO entries.
   * - ``tcms_fifo``
     - ``T``, ``Depth``
     - Up to two pushes and two pops per cycle, two heads, registered count and free count, a clock gate per entry. ``Depth`` is a power of two of at least 2. Issue queue, key FIFO, drain write FIFO.
   * - ``tcms_fifo_ram``
     - ``T``, ``Depth``, ``UseTiles``
     - Up to two pushes and one pop per cycle, one head and the valid bits of the first two entries, registered count and free count. Two banks of ``tcms_ram_1r1w_wide`` and a two-entry head buffer. ``Depth`` is a power of two of at least 4. Report FIFO.
   * - ``tcms_skid``
     - ``T``
     - Valid-ready skid buffer with an output and a skid register, each behind its own clock gate. The intake.
   * - ``tcms_sync``
     - ``Width``, ``ResetValue``
     - Two-flop synchronizer with asynchronous reset. The epoch tick.
   * - ``tcms_ram_1r1w``
     - ``Depth``
     - One read and one write port of 64-bit pair words with a half mask, and a clear port (``clr_i``, ``clr_addr_i``). Tiles or flops as described above. Every bank copy.
   * - ``tcms_ram_1r1w_wide``
     - ``Width``, ``Depth``, ``UseTiles``
     - One read port with a held output and one write port of whole words. Tiles of 128 x 64 side by side for the width and stacked for the depth, or gated flops. The report FIFO.
   * - ``tcms_assert.svh``
     - none
     - ``TCMS_ASSERT``, ``TCMS_ASSUME``, ``TCMS_COVER``, ``TCMS_ASSERT_KNOWN`` on ``clk_i`` and ``rst_ni``, the ``_CLK`` forms for other clocks, and ``TCMS_ASSERT_INIT`` for elaboration checks. They compile to nothing when ``SYNTHESIS`` or ``FORMAL`` is defined.

Adding a build
==============

To add a build named ``NAME``:

#. Write ``rtl/tcms_cfg_pkg_NAME.sv`` with package ``tcms_cfg_pkg`` and every parameter of an existing build.
#. Copy ``rtl/tcms_large.f`` to ``rtl/tcms_NAME.f`` and replace the package file in it.
#. Add ``NAME`` to ``BUILDS`` in the ``Makefile`` and in ``dv/run_tests.py``, and add its tests to ``dv/tests.list``.
#. Run ``make lint``, ``make elab`` and ``make test``.

The parameters must keep to the rules that the RTL and its elaboration checks assume:

* One or two lanes, and at most four rows.
* ``RowCounters`` equals ``BanksPerRow`` times ``BankWords``, and all three are powers of two.
* ``BanksPerRow`` is a multiple of four, and ``BurstBeats`` is a power of two and a multiple of twice the number of bank groups.
* ``IssueQueueDepth`` is a power of two of at least 2 and ``ReportFifoDepth`` one of at least 4. ``KeyFifoDepth`` is a power of two of at least ``IssueQueueDepth + 8 * NumSlots`` (see Key FIFO depth). ``FilterEntries`` is at least twice the number of slots.
* ``ClearWords`` is 128 when the bank copies use tiles, and at least ``BankWords / 2`` when they use flops.
* ``KeyWidth`` is at most 128.

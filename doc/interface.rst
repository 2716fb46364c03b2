==========================
Titania-CMS interface
==========================

Titania-CMS counts packets or bytes per flow key in a count-min sketch with conservative update. Each accepted update carries a 128-bit key and a 16-bit weight. The key is masked, hashed once per row, and the counters it selects are raised to ``max(c, min + w)``, where ``min`` is the smallest of those counters before the update. Counters saturate at 2^32-1. The counters exist in two copies. One copy counts the current epoch while the other is written to memory and cleared. Updates whose estimate reaches a threshold are reported once per epoch.

This document specifies everything that is visible at the ports and registers of ``tcms_top``. It is written so that you can build a reference model and tests from it alone.

Builds
======

A build is selected by the file list that you compile. The widths of every port are fixed per build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Lanes (``NumLanes``)
     - 2
     - 1
   * - Rows (``NumRows``)
     - 4
     - 3
   * - Counters per row (``RowCounters``)
     - 16,384
     - 8,192
   * - Index bits per row
     - 14
     - 13
   * - Image size in bytes
     - 262,144
     - 98,304
   * - File list
     - ``rtl/tcms_large.f``
     - ``rtl/tcms_small.f``

A third build, ``rtl/tcms_formal.f``, has two lanes, two rows of eight counters, an 8-bit key, 8-bit counters that saturate at 255 and 3-bit weights. Its drained image and reports still give every counter a 32-bit field. It exists for formal proofs and core tests and is not a product.

Ports
=====

All ports are synchronous to ``clk_i`` except ``rst_ni`` (asynchronous assertion) and ``epoch_tick_i`` (asynchronous). ``L`` is the number of lanes.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz nominal
   * - ``rst_ni``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released synchronously by the integrator
   * - ``test_en_i``
     - in
     - 1
     - Scan test enable, low in functional operation (see Test enable)
   * - ``s_axis_tvalid_i``
     - in
     - L
     - Update valid, one bit per lane
   * - ``s_axis_tready_o``
     - out
     - L
     - Update ready; all bits are always equal
   * - ``s_axis_tdata_i``
     - in
     - L x 128
     - Flow key per lane; lane ``l`` uses bits ``[128*l+127:128*l]``
   * - ``s_axis_tuser_i``
     - in
     - L x 16
     - Weight per lane (byte count in byte mode, ignored in packet mode)
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Report valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Report ready
   * - ``m_axis_tdata_o``
     - out
     - 192
     - Report word (see Reports)
   * - ``m_axi_aw*``
     - out/in
     - see AXI4
     - Drain write address channel
   * - ``m_axi_w*``
     - out/in
     - see AXI4
     - Drain write data channel
   * - ``m_axi_b*``
     - in/out
     - see AXI4
     - Drain write response channel
   * - ``paddr_i``
     - in
     - 12
     - APB4 address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes (ignored; every write writes all 32 bits)
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection (ignored)
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error
   * - ``epoch_tick_i``
     - in
     - 1
     - External epoch tick, asynchronous; a rising edge requests a swap
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level

The AXI4 master is write-only. It has no read channels.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Value
   * - ``m_axi_awid_o``
     - 4
     - Always 0
   * - ``m_axi_awaddr_o``
     - 64
     - Burst address
   * - ``m_axi_awlen_o``
     - 8
     - 15 (16 beats)
   * - ``m_axi_awsize_o``
     - 3
     - 4 (16 bytes per beat)
   * - ``m_axi_awburst_o``
     - 2
     - 1 (INCR)
   * - ``m_axi_awcache_o``
     - 4
     - 2 (normal, non-cacheable, non-bufferable)
   * - ``m_axi_awprot_o``
     - 3
     - 0
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - 1 each
     - Handshake
   * - ``m_axi_wdata_o``
     - 128
     - Four counters
   * - ``m_axi_wstrb_o``
     - 16
     - All ones
   * - ``m_axi_wlast_o``
     - 1
     - Last beat of a burst
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - 1 each
     - Handshake
   * - ``m_axi_bid_i``
     - 4
     - Ignored
   * - ``m_axi_bresp_i``
     - 2
     - Response; anything but OKAY (0) is an error
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - 1 each
     - Handshake

Updates
=======

Acceptance and order
--------------------

A lane's update is accepted in a cycle in which its ``s_axis_tvalid_i`` bit and ``s_axis_tready_o`` are both high. All lanes share one ready, so an update is accepted on each valid lane in the same cycle. The block behaves exactly as if it applied the accepted updates one at a time in acceptance order, and in one cycle lane 0 comes before lane 1. Counters, estimates, reports and drained images all follow from that order. Nothing else about the internal timing is visible.

``s_axis_tready_o`` is low while ``rst_ni`` is low, during the memory clear after reset, while ``CTRL.ENABLE`` is 0, in the cycle in which a swap marker is taken, and while its internal queues are full. The queues fill when updates arrive faster than they are applied or when reports cannot leave. AXI4-Stream rules apply: once you raise ``TVALID`` on a lane, keep it and the data stable until the transfer.

Weight and mask
---------------

The weight ``w`` of an update is 1 in packet mode and ``s_axis_tuser_i`` in byte mode (``MODE.BYTE``). A weight of 0 in byte mode is a normal update that changes no counter. Its estimate is the current minimum.

The key is ANDed with the 128-bit key mask (``KEY_MASK0`` to ``KEY_MASK3``) before anything else. Word ``KEY_MASKn`` covers key bits ``[32n+31:32n]``. Every use of the key below, including the report, uses the masked key.

Hash
----

Row ``r`` hashes the 16 bytes of the masked key with a reflected CRC-32 over its own polynomial and seed. Byte ``i`` of the key is bits ``[8i+7:8i]``, and byte 0 is processed first.

.. code-block:: text

   c = ~seed[r]
   for i in 0..15:
       c = c ^ byte[i]
       repeat 8 times:
           c = (c >> 1) ^ (poly[r] if (c & 1) else 0)
   h[r] = ~c
   index[r] = h[r] mod RowCounters

.. list-table::
   :header-rows: 1

   * - Row
     - Polynomial (normal)
     - ``poly[r]`` (reflected)
     - Name
   * - 0
     - 0x04C11DB7
     - 0xEDB88320
     - CRC-32 (IEEE 802.3)
   * - 1
     - 0x1EDC6F41
     - 0x82F63B78
     - CRC-32C (Castagnoli)
   * - 2
     - 0x741B8CD7
     - 0xEB31D82E
     - CRC-32K (Koopman)
   * - 3
     - 0x814141AB
     - 0xD5828281
     - CRC-32Q

The small build uses rows 0 to 2. Row 0 equals zlib's ``crc32(seed, key, 16)``, so you can check it against zlib. With a seed of 0, rows 0 and 1 are the standard CRC-32 and CRC-32C of the key bytes.

Conservative update
-------------------

Let ``c[r]`` be the counter of row ``r`` at ``index[r]`` in the active copy, and ``m`` the smallest ``c[r]``. The update sets every ``c[r]`` to ``max(c[r], sat(m + w))`` and its estimate is ``sat(m + w)``, where ``sat`` limits to 2^32-1. The estimate is therefore the smallest counter after the update. A counter at 2^32-1 stays there.

Epochs
======

An epoch is the time between two swaps. At a swap the copies change roles. The copy that counted the old epoch becomes the shadow copy. Its dirty cache lines are written back, it is written to memory (the drain) and it is cleared, while the other copy, which is all zero, counts the new epoch. The epoch number starts at 0 after reset and increments by one at every swap.

Swap requests
-------------

A swap is requested by any of these sources:

* the epoch timer, when ``CTRL.TIMER_EN`` and ``CTRL.ENABLE`` are 1;
* a write of 1 to ``CMD.SWAP``, which requests a swap in the cycle after its access phase;
* a rising edge of ``epoch_tick_i`` while ``CTRL.TICK_EN`` is 1. The tick is synchronized with two flops. It must stay high for at least two clock cycles and low for at least two clock cycles between edges, and a swap is requested about three cycles after the edge. A tick that is high when the reset ends makes no edge until it has been low. A change of ``CTRL.TICK_EN``, either way, in the three cycles after an edge may or may not apply to that edge.

Requests from several sources in one cycle make one swap. The timer counts clock cycles while ``CTRL.ENABLE`` and ``CTRL.TIMER_EN`` are both 1, and holds its count otherwise. It restarts from 0 when a swap marker is taken and when it raises a request, and it raises a request when it has counted ``PERIOD`` cycles. ``PERIOD`` holds a value from 40,000 to 20,000,000 cycles (100 us to 50 ms at 400 MHz). A write outside that range stores the nearest limit. A new ``PERIOD`` applies at once to the running count, so a count already at or past it raises a request in the next cycle in which the timer runs.

A swap is in progress from the cycle its marker is taken through the cycle in which its drain receives its last write response. Its drain starts once every update accepted before the marker has been applied. Updates need room in the report queue, so while ``m_axis_tready_i`` keeps that queue full, the drain does not start. A request that arrives after a swap has been requested but before its marker is taken merges into that swap and is not counted. A request that arrives while a swap is in progress, other than in the cycle in which that swap ends, or during the memory clear after reset, is held. It sets ``STATUS.HELD`` and ``INT_STATUS.SWAP_HELD`` and increments ``HELD_SWAPS``. Further requests while a swap is held merge into it and increment ``HELD_SWAPS`` too. Requests from several sources in one cycle count once. The held swap starts in the cycle after the swap in progress ends.

The marker
----------

A swap starts when the intake takes its marker. In that cycle no update is accepted, so a swap stalls input for one cycle. The intake takes a requested marker in the first cycle in which its internal queues have room, ahead of any waiting update. While the queues are full, for example because ``m_axis_tready_i`` holds reports back, the marker waits, and requests in that time merge into its swap. The marker sits in the stream between the last update of the old epoch and the first update of the new one. Every update accepted before it counts in the old epoch and every update accepted after it counts in the new one.

Epoch configuration
-------------------

The key mask, ``MODE``, the four seeds and ``THRESHOLD`` form the epoch configuration. You write them into pending registers, which read back what you wrote. The values in use change only as one set:

* When a marker is taken and ``CMD.APPLY`` has been written since the last marker, the whole pending set becomes the configuration of the new epoch, and ``STATUS.APPLY_PENDING`` clears. Without ``CMD.APPLY`` the new epoch keeps the current configuration. This lets you write several registers without a swap splitting them.
* When you write ``CMD.APPLY`` while ``CTRL.ENABLE`` is 0, the block is idle and the active copy has counted no update since it was last cleared, the pending set takes effect at once and ``STATUS.APPLY_PENDING`` reads 0 afterwards, also where an earlier ``CMD.APPLY`` was still pending. Because the active copy then holds no update of this epoch, the epoch is counted under one configuration, as if the set had taken effect at its marker.

A write to a pending register, or to ``CMD.APPLY``, in the same cycle as a marker is taken belongs to the next marker. After reset the configuration in use is the reset value of the pending registers: all mask bits set, packet mode, seeds 0 and threshold 0 (no reports).

Drain
-----

The drain writes the shadow copy to memory and clears it. The image starts at the 4 KiB-aligned address in ``DRAIN_BASE_HI`` and ``DRAIN_BASE_LO``, read when the drain starts. Counter ``i`` of row ``r`` is the little-endian 32-bit word at ``base + 4 * (r * RowCounters + i)``, so beat ``k`` of row ``r`` carries counters ``4k`` to ``4k+3`` with counter ``4k`` in data bits ``[31:0]``.

The image is written in ascending address order in INCR bursts of 16 beats of 16 bytes, which never cross a 4 KiB boundary. At most eight bursts are outstanding, counted from the address handshake to the write response. The write data of a burst may come before or after its address, as AXI4 allows. Every burst of the image is written, including bursts of regions that hold only zeros. After the drain the shadow copy is all zero.

The drain ends in the cycle of the last write response handshake. From the next cycle ``LAST_EPOCH`` holds the number of the epoch that was drained, ``INT_STATUS.DRAIN_DONE`` is set, and ``STATUS.IMAGE_BAD`` tells whether any response of this drain was not OKAY.

A response other than OKAY does not stop the drain. In the cycle of its handshake it increments ``DRAIN_ERRORS`` and sets ``INT_STATUS.DRAIN_ERR``, and it marks the image of this drain bad, which ``STATUS.IMAGE_BAD`` shows once the drain has ended. If ``INT_STATUS.DRAIN_ERR`` was 0 before, the burst's address is captured in ``DRAIN_ERR_ADDR_HI`` and ``DRAIN_ERR_ADDR_LO``, so these hold the first failing address since you last cleared the interrupt bit.

Reports
=======

Every update with an estimate of at least ``THRESHOLD`` is a candidate, unless ``THRESHOLD`` is 0, which turns reporting off. A candidate's masked key is looked up in a filter of 64 keys. If the key is there, nothing is reported. If it is not, the block emits a report and enters the key. When the filter already holds 64 keys, the oldest entry is replaced, ``FILTER_EVICTIONS`` increments and ``INT_STATUS.FILTER_EVICT`` is set. The evicted key can then be reported again in the same epoch. No first report of a key is ever lost. The filter is emptied at every swap, at the marker's place in the update order, and the new threshold takes effect at the same place.

Two updates of one key in one cycle behave as if sequential. The first one that reaches the threshold is reported and the second is not.

.. list-table::
   :header-rows: 1

   * - ``m_axis_tdata_o`` bits
     - Field
   * - ``[127:0]``
     - Masked key
   * - ``[159:128]``
     - Estimate
   * - ``[191:160]``
     - Epoch number in which the update counted

Reports leave in acceptance order of the updates that made them. They are never dropped. When ``m_axis_tready_i`` is held low, the block fills an internal queue and then lowers ``s_axis_tready_o`` until reports can leave again. Each report is one transfer. There is no ``TLAST``.

Registers
=========

The APB4 slave is 32 bits wide with 12 address bits. It completes every transfer with no wait state. ``pready_o`` is high from the second cycle after reset, so a transfer whose setup phase falls in the first cycle completes normally. An access to an address that is not in the table completes with ``pslverr_o`` high, reads 0 and changes nothing. A write to a read-only register and a read of ``CMD`` complete without error and change nothing, and a read of ``CMD`` returns 0. Bits that the table does not define read 0 and ignore writes. ``pslverr_o`` is high only in the access phase of a transfer to an unmapped address. Address bits ``[1:0]`` are ignored. ``prdata_o`` is 0 in every cycle that is not the access phase of a read, so read data does not toggle during writes and idle cycles.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x54434D53
     - Block identifier
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - ``[3:0]`` lanes, ``[7:4]`` rows, ``[12:8]`` index bits per row, ``[31:16]`` major version (1)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` ENABLE, ``[1]`` TIMER_EN, ``[2]`` TICK_EN
   * - 0x00C
     - ``CMD``
     - WO
     - 0
     - ``[0]`` SWAP: request a swap. ``[1]`` APPLY: apply the pending configuration at the next marker
   * - 0x010
     - ``STATUS``
     - RO
     - see fields
     - ``[0]`` CLEARING, ``[1]`` SWAP_BUSY (a swap is in progress), ``[2]`` DRAINING, ``[3]`` HELD, ``[4]`` APPLY_PENDING, ``[5]`` IMAGE_BAD (last finished drain), ``[6]`` IDLE, ``[7]`` ACTIVE_COPY (0 after reset, toggles at every swap, after its marker and before its drain starts)
   * - 0x014
     - ``INT_STATUS``
     - RW1C
     - 0
     - ``[0]`` DRAIN_DONE, ``[1]`` DRAIN_ERR, ``[2]`` FILTER_EVICT, ``[3]`` SWAP_HELD, ``[4]`` SWAP (a marker was taken)
   * - 0x018
     - ``INT_ENABLE``
     - RW
     - 0
     - Same bits as ``INT_STATUS``
   * - 0x01C
     - ``EPOCH``
     - RO
     - 0
     - Current epoch number
   * - 0x020
     - ``PERIOD``
     - RW
     - 40,000
     - Timer period in cycles, stored clamped to 40,000 .. 20,000,000
   * - 0x024
     - ``THRESHOLD``
     - RW, pending
     - 0
     - Report threshold; 0 turns reporting off
   * - 0x028
     - ``MODE``
     - RW, pending
     - 0
     - ``[0]`` BYTE: 1 counts ``s_axis_tuser_i``, 0 counts 1 per update
   * - 0x030 .. 0x03C
     - ``KEY_MASK0`` .. ``KEY_MASK3``
     - RW, pending
     - 0xFFFFFFFF
     - Key mask, word ``n`` at 0x030 + 4n
   * - 0x040 .. 0x04C
     - ``SEED0`` .. ``SEED3``
     - RW, pending
     - 0
     - Row seeds; the small build maps ``SEED3`` but does not use it
   * - 0x050
     - ``DRAIN_BASE_LO``
     - RW
     - 0
     - Image base bits ``[31:12]`` in ``[31:12]``; bits ``[11:0]`` read 0
   * - 0x054
     - ``DRAIN_BASE_HI``
     - RW
     - 0
     - Image base bits ``[63:32]``
   * - 0x058
     - ``DRAIN_ERR_ADDR_LO``
     - RO
     - 0
     - First failing burst address, bits ``[31:0]``
   * - 0x05C
     - ``DRAIN_ERR_ADDR_HI``
     - RO
     - 0
     - First failing burst address, bits ``[63:32]``
   * - 0x060
     - ``LAST_EPOCH``
     - RO
     - 0
     - Epoch number of the last finished drain
   * - 0x080
     - ``UPDATES``
     - RC
     - 0
     - Accepted updates
   * - 0x084
     - ``STALL_CYCLES``
     - RC
     - 0
     - Cycles with a lane's ``TVALID`` high and ``TREADY`` low
   * - 0x088
     - ``FOLDS``
     - RC
     - 0
     - Updates merged into an older update in flight (depends on internal timing)
   * - 0x08C
     - ``HELD_SWAPS``
     - RC
     - 0
     - Swap requests held or merged
   * - 0x090
     - ``REPORTS``
     - RC
     - 0
     - Reports emitted, counted when a report is queued for ``m_axis``, which can be before its transfer
   * - 0x094
     - ``FILTER_EVICTIONS``
     - RC
     - 0
     - Filter entries replaced while full
   * - 0x098
     - ``DRAIN_ERRORS``
     - RC
     - 0
     - Write responses other than OKAY

Counters marked RC are 32 bits, wrap around, and are cleared by a write of any value. ``UPDATES`` and ``STALL_CYCLES`` count an acceptance or a stall in its own cycle. ``irq_o`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. ``STATUS.IDLE`` is 1 when no update is in the block, no swap is in progress and the clear has finished. An update is in the block from the cycle after its acceptance until its report, if it has one, has been transferred on ``m_axis``, so a read whose access phase falls in the acceptance cycle itself can still show ``IDLE`` as 1. This keeps ``s_axis_tvalid_i`` out of the read data path. The block is idle, for ``CMD.APPLY``, exactly when ``STATUS.IDLE`` is 1.

The register header for software is ``sw/tcms_regs.h``.

Reset
=====

The block has one clock and one reset. The reset is asynchronous, and a low pulse that spans one rising edge of ``clk_i`` is enough. While ``rst_ni`` is low, ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low, and every register returns to its reset value. While ``rst_ni`` is low and ``test_en_i`` is low, the block makes no RAM access (read, write or clear) and enables no pipeline register or clock gate, also when ``clk_i`` keeps running. A reset abandons a drain in progress. Reset the memory interconnect together with the block, because responses to bursts issued before the reset are not expected afterwards.

After ``rst_ni`` rises, the block clears both copies of the counters, which takes 128 cycles plus a few, and ``STATUS.CLEARING`` is 1 meanwhile. The first clear write is made at the second rising edge of ``clk_i`` after the release. The registers answer from the first cycle after reset, and ``s_axis_tready_o`` stays low until the clear has finished and you set ``CTRL.ENABLE``. Swap requests during the clear are held, and a held swap takes its marker in the first cycle after the clear, ahead of any update, so epoch 0 then counts nothing. The first epoch after reset is epoch 0 and starts with all counters at zero.

Test enable
===========

``test_en_i`` opens every clock gate of the block, so that scan insertion can shift through the gated registers. Tie it low, or drive it low from the test controller, in functional operation. While it is high every gated register is clocked in every cycle. Every gated register also keeps its own load enable, so the behaviour at the ports and registers is unchanged, and the only difference is the clock power of the gated groups. The idle figure below holds only with ``test_en_i`` low.

Where requests meet
===================

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two lanes carry updates in one cycle, with the same key or not
     - Lane 0 is applied first, then lane 1
   * - Swap requests from several sources in one cycle
     - One swap
   * - A swap request while a swap is in progress or held
     - Held, counted in ``HELD_SWAPS``, merged with any held swap
   * - Drain end and a new request in one cycle
     - The request starts a swap at once and is not counted
   * - A write to a pending register or ``CMD.APPLY`` in the cycle a marker is taken
     - Takes effect at the next marker
   * - A write to an RC counter in a cycle in which it would increment
     - The counter reads 0 afterwards
   * - A W1C write to ``INT_STATUS`` in a cycle in which the same event occurs
     - The bit stays set
   * - Two updates of one key reach the threshold in one cycle
     - One report, for the first
   * - A held swap when the swap in progress ends
     - The held swap starts in the next cycle
   * - ``CMD.APPLY`` while disabled, in the cycle of a drain's last write response
     - Waits for the next marker, because the swap is still in progress in that cycle

Measured figures
================

The testbench measures these figures exactly as defined here. Every SRAM access goes through one of two RAM wrappers, ``tcms_ram_1r1w`` for the counters (ports ``re_i``, ``we_i``, ``wdata_i``, ``clr_i``) and ``tcms_ram_1r1w_wide`` for the report FIFO (ports ``re_i``, ``we_i``). Every datapath pipeline register goes through ``tcms_pipe_reg`` (port ``en_i``) and every clock gate through ``tcms_clock_gate`` (ports ``en_i`` and ``test_en_i``), so a testbench can count their enables by binding to these modules without knowing the rest of the design. The report FIFO's RAM enables count toward the idle figure only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Requirement
   * - Updates per cycle
     - Accepted updates divided by the cycles from the first to the last acceptance, with every lane's ``TVALID`` always high, ``m_axis_tready_i`` always high and no swap
     - Large at least 1.5, small at least 0.95, over one million updates (uniform keys over one million flows, and Zipf skew 1.1 over 100,000 flows)
   * - Write enables per update
     - RAM wrapper write enables that write a nonzero value into a written half (only the drain and the clear write zeros), counted from reset until the drain that follows the workload has ended, divided by the updates accepted in that one epoch
     - Large at most 2.0 on the Zipf workload
   * - Idle
     - From 32 cycles after the latest of the last acceptance, the last report transfer, the last drain write response and the last ``CMD.APPLY`` that took effect at once, with no swap requested, no RAM wrapper enable (read, write or clear), no ``tcms_pipe_reg`` enable and no clock-gate enable (``en_i`` or ``test_en_i``) in any cycle, with ``test_en_i`` low
     - Holds, also after a timer swap while idle
   * - Drain cycles
     - From the first ``m_axi_awvalid_o`` of a drain to the handshake of its last write response, with 200 ns response latency and no backpressure
     - Large at most 20,000
   * - Swap stall
     - Cycles with ``s_axis_tready_o`` low caused by one swap, with every lane's ``TVALID`` high and ``m_axis_tready_i`` high
     - At most 2

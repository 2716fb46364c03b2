====================================
Titania-CMS stateful stage interface
====================================

The stateful stage is one stage of a switch's match-action pipeline. It holds an array of 64-bit words in SRAM and runs one of eight programmable register actions on an entry of that array for every request. The action reads the entry, evaluates two conditions, updates the entry through four predicated ALUs, writes it back and returns a 32-bit result. Every request takes the same number of cycles, and the stage accepts one request per clock. Typical uses are per-flow counters and timestamps, Bloom filters, sequence-number checks, flowlet gaps and token state.

This document specifies everything that is visible at the ports and registers of ``tcms_salu_top``. It is written so that you can build a reference model and tests from it alone.

Builds
======

A build is selected by the file list that you compile.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - Words
     - Request index width
     - Programs
   * - Large
     - ``rtl/tcms_salu_large.f``
     - 16,384
     - 20
     - 8
   * - Small
     - ``rtl/tcms_salu_small.f``
     - 2,048
     - 17
     - 8
   * - Formal
     - ``rtl/tcms_salu_formal.f``
     - 8
     - 9
     - 2

The request index width is log2 of the words plus 6, so a region of 1-bit entries can cover the whole array. The formal build exists for proofs. It keeps the pipeline, the latency and the field rules of the other builds, and in it a request that names program 2 to 7 behaves as for a disabled program, and a ``CMD.APPLY`` that names one is refused.

Ports
=====

All ports are synchronous to ``clk_i`` except ``rst_ni``, whose assertion is asynchronous. ``IW`` is the request index width of the build.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low, asynchronous assertion
   * - ``test_en_i``
     - in
     - 1
     - Clock-gate test enable for scan. Tie it low in functional operation
   * - ``req_valid_i``
     - in
     - 1
     - Request valid
   * - ``req_ready_o``
     - out
     - 1
     - Request ready, driven from a register
   * - ``req_index_i``
     - in
     - IW
     - Entry index within the program's region
   * - ``req_prog_i``
     - in
     - 3
     - Program number
   * - ``req_a_i``, ``req_b_i``
     - in
     - 32 each
     - Operands A and B
   * - ``rsp_valid_o``
     - out
     - 1
     - Response valid, high for one cycle per request
   * - ``rsp_result_o``
     - out
     - 32
     - Result
   * - ``rsp_pred_o``
     - out
     - 4
     - Predicate, one-hot of the two condition outcomes
   * - ``rsp_error_o``
     - out
     - 1
     - The request made no access (disabled program or index outside the region)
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
   * - ``irq_o``
     - out
     - 1
     - Interrupt, active high, level

With ``test_en_i`` high, every clock gate passes the clock in every cycle. The function of the stage does not change, because every gated register keeps its own enable, but the idle figure below no longer holds.

Requests and responses
======================

Acceptance and latency
----------------------

A request is accepted in a cycle in which ``req_valid_i`` and ``req_ready_o`` are both high. The response to a request accepted in cycle ``t`` is given in cycle ``t + L`` with ``L = 6``, for every request and every program. ``rsp_valid_o`` is high in exactly those cycles. The response port has no ready, so you must take every response in its cycle. ``rsp_result_o``, ``rsp_pred_o`` and ``rsp_error_o`` carry no meaning while ``rsp_valid_o`` is low.

``req_ready_o`` is low only in these cycles:

* while ``rst_ni`` is low and until the clear after reset has finished (``STATUS.READY``);
* in the three cycles after the APB access cycle of a ``CMD.APPLY`` that moves a region (see `Program changes`_);
* in a CPU bubble (see `CPU operations`_).

You may hold ``req_valid_i`` high or low in any cycle. The stage does not require a request to stay on the port until it is accepted.

Order
-----

Requests, and the CPU operations that you start through the registers, enter the pipeline one at a time. A request accepted in cycle ``t`` enters in cycle ``t + 1``. A CPU operation enters in a cycle in which no request enters, as given in `CPU operations`_. The stage behaves exactly as if it applied the ops one at a time in the order in which they enter. The array, every result, predicate and error flag, the CPU read data and the counters all follow from that order. Nothing else about the internal timing is visible, except through the memory read and write counts defined in `Memory reads and writes`_.

Entries and regions
===================

The array is a flat memory of 64-bit words. Each program owns a region, given by a base word, a size of ``2^n`` entries and an entry width of 1, 8, 16, 32 or 64 bits. Entries narrower than 64 bits are packed into words from bit 0 upwards. Entry ``i`` of a region of width ``w`` below 64 lies in word ``base + (i >> log2(64 / w))`` at bits ``[f * w + w - 1 : f * w]``, where ``f = i mod (64 / w)``. Entry ``i`` of a region of width 64 is the whole word ``base + i``.

Every entry has two 32-bit halves, lo and hi. A 64-bit entry has lo in word bits ``[31:0]`` and hi in bits ``[63:32]``. Every narrower entry has only lo, which is the entry itself, and its hi reads as 0 and is never written.

A region covers ``max(1, 2^n / (64 / w))`` words from its base. A request whose index is ``2^n`` or more is outside the region.

Programs
========

Fields
------

A program holds these fields. Their encodings and the register bits that hold them are given in `Program registers`_.

* ``ENABLE``, ``WIDTH``, ``SIZE_LOG2`` (``n``) and ``BASE``: the region.
* Two condition units, 0 and 1, each with ``EN``, ``SEL_A``, ``SEL_B`` and ``CMP``.
* Four ALUs, ``LO1``, ``LO2``, ``HI1`` and ``HI2``, each with ``OP``, ``SEL_A``, ``SEL_B`` and a truth table ``TRUTH``.
* An output with ``SEL`` and its own truth table ``TRUTH``.
* Two 32-bit constants, ``K0`` and ``K1``.

Operation width
---------------

Every operation of a request is done at its operation width ``v``, which is the entry width for widths 1, 8, 16 and 32, and 32 for each half of a 64-bit entry. Every operand is first truncated to its low ``v`` bits, and every result is kept modulo ``2^v``. Signed compares read the ``v``-bit values as two's complement, so for ``v = 1`` the value 1 is -1.

Operands
--------

.. list-table::
   :header-rows: 1

   * - ``SEL`` code
     - Operand
   * - 0
     - ``LO``, the entry's lo half before this request
   * - 1
     - ``HI``, the entry's hi half before this request (0 unless the width is 64)
   * - 2
     - ``A``, the request's operand A
   * - 3
     - ``B``, the request's operand B
   * - 4
     - ``K0``
   * - 5
     - ``K1``
   * - 6
     - Zero
   * - 7
     - Reserved

Conditions
----------

Condition unit ``j`` compares its operands ``x`` (``SEL_A``) and ``y`` (``SEL_B``) at width ``v`` and gives ``c_j``. A condition unit whose ``EN`` is 0 gives true.

.. list-table::
   :header-rows: 1

   * - ``CMP`` code
     - Outcome
   * - 0
     - ``x == y``
   * - 1
     - ``x != y``
   * - 2
     - ``x < y``, unsigned
   * - 3
     - ``x >= y``, unsigned
   * - 4
     - ``x < y``, signed
   * - 5
     - ``x >= y``, signed
   * - 6, 7
     - Reserved

The two outcomes select one of four cases, ``s = 2 * c_1 + c_0``. The predicate is ``1 << s``, a one-hot 4-bit value. A truth table is a 4-bit field, and it is true for a request when its bit ``s`` is 1. So ``4'b1111`` is always true, ``4'b0000`` never, ``4'b1010`` is true when ``c_0`` is true, and ``4'b1100`` when ``c_1`` is true.

ALUs
----

An ALU computes from its operands ``x`` (``SEL_A``) and ``y`` (``SEL_B``) at width ``v``:

.. list-table::
   :header-rows: 1

   * - ``OP`` code
     - Name
     - Result
   * - 0
     - SET
     - ``x``
   * - 1
     - ADD
     - ``(x + y) mod 2^v``
   * - 2
     - SUB
     - ``(x - y) mod 2^v``
   * - 3
     - SADD
     - ``min(x + y, 2^v - 1)``
   * - 4
     - SSUB
     - ``x - y`` if ``x > y``, else 0
   * - 5
     - MIN
     - unsigned minimum of ``x`` and ``y``
   * - 6
     - MAX
     - unsigned maximum of ``x`` and ``y``
   * - 7
     - AND
     - ``x & y``
   * - 8
     - OR
     - ``x | y``
   * - 9
     - XOR
     - ``x ^ y``
   * - 10
     - ANDN
     - ``x & ~y``
   * - 11 to 15
     - Reserved
     -

The new lo is the result of ``LO1`` if its truth table is true, else the result of ``LO2`` if its truth table is true, else the old lo. For a 64-bit entry the new hi follows in the same way from ``HI1`` and ``HI2``. For every other width the hi ALUs have no effect and the new hi is 0. Both halves see the same old values, so a hi ALU that selects ``LO`` gets the old lo. The entry is then written back with the new lo, and the new hi for a 64-bit entry. The rest of the word does not change.

Output
------

If the output's truth table is true, the result is the selected value, zero-extended to 32 bits. Otherwise the result is 0.

.. list-table::
   :header-rows: 1

   * - Output ``SEL`` code
     - Value
   * - 0
     - old lo
   * - 1
     - old hi
   * - 2
     - new lo
   * - 3
     - new hi
   * - 4
     - the predicate
   * - 5 to 7
     - Reserved

``rsp_pred_o`` always carries the predicate, whatever the output's truth table.

Errors
------

A request makes no access when its program is disabled or when its index is outside the program's region. Its response has ``rsp_error_o`` high, a result of 0 and a predicate of 0. It counts in ``ERRORS`` and sets ``INT_STATUS.REQ_ERROR``. It changes nothing in the array.

Program changes
---------------

You write a program into the staging registers (``STAGE_*``) and then write ``CMD`` with ``OP = APPLY`` and ``PROG`` set to the program's number. An accepted ``APPLY`` copies every staging register into the program's active fields. The APB access cycle of that write is the boundary. Requests accepted up to and including that cycle use the old fields of the program, and requests accepted after it use the new ones. The staging registers keep their values, so you can apply one set to several programs.

``APPLY`` is refused, with ``pslverr_o`` high in its access phase, when ``PROG`` names no program of the build, or when ``STAGE_REGION.ENABLE`` is 1 and any of these holds:

* ``WIDTH`` is above 4 or ``SIZE_LOG2`` is above the request index width;
* any select, compare, opcode or output select field holds a reserved code (this includes the fields of disabled condition units and of the hi ALUs);
* the region ends past the array, that is ``BASE`` plus the region's words is above the number of words;
* the region overlaps the region of another enabled program whose width is different.

A refused ``APPLY`` sets ``INT_STATUS.APPLY_REFUSED`` and changes nothing else. An ``APPLY`` with ``STAGE_REGION.ENABLE`` at 0 is never refused except for ``PROG``, and disables the program. Regions of the same width may overlap, so several programs can work on the same entries.

An ``APPLY`` moves a region when the new ``ENABLE`` is 1 and either the old ``ENABLE`` is 0 or ``WIDTH``, ``SIZE_LOG2`` or ``BASE`` changes. ``req_ready_o`` is then low in the three cycles after the access cycle, so the first request with the new fields is accepted no earlier than four cycles after the last with the old ones. Any other accepted ``APPLY`` costs no cycle.

CPU operations
==============

Commands
--------

You can read, write or read-and-clear one 64-bit word of the array, or fill a range of words with one value, through the registers. Each command is a write to ``CMD``:

.. list-table::
   :header-rows: 1

   * - ``CMD.OP``
     - Command
     - Effect
   * - 2
     - READ
     - ``CPU_RDATA_HI`` and ``CPU_RDATA_LO`` get the word at ``CPU_ADDR``
   * - 3
     - WRITE
     - The word at ``CPU_ADDR`` becomes ``{CPU_WDATA_HI, CPU_WDATA_LO}``
   * - 4
     - READ_CLEAR
     - As READ, and the word becomes 0 in the same op
   * - 5
     - FILL
     - Words ``CPU_ADDR`` to ``CPU_ADDR + FILL_COUNT - 1`` become ``{CPU_WDATA_HI, CPU_WDATA_LO}``, one op per word in ascending order

A command takes ``CPU_ADDR``, ``FILL_COUNT``, ``CPU_WDATA_*`` and ``CPU_WAIT`` in its access cycle, so later writes to these registers affect only later commands. CPU addresses are word addresses and ignore the programs. ``CMD.OP`` of 0 does nothing. A READ, WRITE, READ_CLEAR or FILL is refused, with ``pslverr_o`` high in its access phase, when ``STATUS.READY`` is 0, when ``STATUS.BUSY`` is 1, when ``CPU_ADDR`` is not below the number of words, or for FILL when ``FILL_COUNT`` is 0 or ``CPU_ADDR + FILL_COUNT`` is above the number of words. ``CMD.OP`` of 6 or 7 is refused too. A refused command sets ``INT_STATUS.CMD_REFUSED`` and changes nothing else.

Timing and bubbles
------------------

Let ``a`` be the access cycle of an accepted command. ``STATUS.BUSY`` reads 1 from cycle ``a + 1``. Each word of the command is one op. The first word is pending from cycle ``p = a + 1``, and each later word of a fill is pending from the cycle in which the word before it enters the pipeline.

* A word pending from cycle ``p`` enters the pipeline in cycle ``c + 1``, where ``c`` is the first cycle from ``p`` on in which no request is accepted.
* If a request is accepted in every cycle from ``p`` to ``p + CPU_WAIT - 1`` (for ``CPU_WAIT`` of 0, always), ``req_ready_o`` is low in cycle ``p + CPU_WAIT``. This is a CPU bubble. It counts in ``BUBBLES``, also when ``req_ready_o`` is low in that cycle for another reason as well.

A word therefore enters no later than cycle ``p + CPU_WAIT + 1``. Cycles in which ``req_ready_o`` is low for another reason, or ``req_valid_i`` is low, let a word enter without a bubble. When the last word of a command has entered in cycle ``e``, the read data of a READ or READ_CLEAR is in ``CPU_RDATA_*``, ``STATUS.BUSY`` reads 0 and ``INT_STATUS.CPU_DONE`` is set, all from cycle ``e + 5``. For a W1C write to ``INT_STATUS``, the completion event is in cycle ``e + 4``, so a write in cycle ``e + 5`` clears the bit. A one-word command under full load thus completes within ``CPU_WAIT + 7`` cycles of its access cycle, inside the specification's bound of ``CPU_WAIT + L + 4``.

Memory reads and writes
=======================

The pipeline forwards words between ops that are close together, so not every op reads or writes the SRAM. The counts are visible in ``RAM_READS`` and ``RAM_WRITES``, and they follow exactly from these rules. In the rules, the distance from an older op to a younger one is the difference of the cycles in which they entered. A source is an op that can change a word: a request that makes an access, a WRITE, a READ_CLEAR or a fill word. A WRITE, a READ_CLEAR and a fill word are known-word sources. Two requests are on the same field when their entries occupy the same bits of the same word.

A request that makes an access, a READ and a READ_CLEAR read their word once, unless one of these holds:

* a source on the same word is at distance 2 or 3;
* a known-word source on the same word is at distance 1;
* the op is a request, and a request on the same field is at distance 1.

A WRITE and a fill word never read. An error makes no read and no write.

A source has a change when its word after it differs from its word before it, when it is a WRITE or a fill word, or when it has inherited a change. A source with a change writes its word once, unless the op at distance 1 after it is a request that makes an access on the same word. In that case it does not write, and that request inherits the change. A run of requests on one word, one per cycle, therefore makes one write, at its end, and a request that changes nothing and inherits nothing makes no write.

The clear after reset is not counted.

Reset
=====

The stage has one clock and one reset. The reset is asynchronous, and a low pulse that spans one rising edge of ``clk_i`` is enough. While ``rst_ni`` is low, ``req_ready_o``, ``rsp_valid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low and every register returns to its reset value. Every program is disabled with all its fields 0, the staging registers are 0, and a CPU command in progress is abandoned. The array's contents are lost.

While ``rst_ni`` is low, the stage makes no SRAM access and enables no pipeline register or clock gate, also when ``clk_i`` keeps running. After ``rst_ni`` rises, the stage clears the array to zero, starting at the first rising edge of ``clk_i``. This takes 128 cycles (8 in the formal build) plus a few. ``STATUS.READY`` is 0 meanwhile, ``req_ready_o`` is low, and CPU commands are refused. ``req_ready_o`` rises in the cycle in which ``STATUS.READY`` first reads 1, unless a bubble or an ``APPLY`` window holds it low. The registers answer from the first cycle after reset. ``pready_o`` is high from the second cycle after reset, so a transfer whose setup phase falls in the first cycle completes normally.

Registers
=========

The APB4 slave is 32 bits wide with 12 address bits. It completes every transfer with no wait state. An access to an address that is not in the tables completes with ``pslverr_o`` high, reads 0 and changes nothing. A write to a read-only register completes without error and changes nothing. A read of ``CMD`` returns 0. Bits that the tables do not define read 0 and ignore writes. ``pslverr_o`` is high only in the access phase of a transfer to an unmapped address and of a refused ``CMD`` write. Address bits ``[1:0]`` are ignored. ``prdata_o`` is 0 in every cycle that is not the access phase of a read.

Control and status
------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x53414C55
     - Block identifier
   * - 0x004
     - ``PARAMS``
     - RO
     - per build
     - ``[4:0]`` log2 of the words, ``[12:8]`` request index width, ``[19:16]`` L, ``[27:24]`` programs
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` READY (the clear has finished), ``[1]`` BUSY (a CPU command is in progress)
   * - 0x00C
     - ``CMD``
     - WO
     - 0
     - ``[2:0]`` OP (0 none, 1 APPLY, 2 READ, 3 WRITE, 4 READ_CLEAR, 5 FILL), ``[6:4]`` PROG for APPLY
   * - 0x010
     - ``INT_STATUS``
     - RW1C
     - 0
     - ``[0]`` REQ_ERROR, ``[1]`` APPLY_REFUSED, ``[2]`` CMD_REFUSED, ``[3]`` CPU_DONE
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - 0
     - Same bits as ``INT_STATUS``
   * - 0x018
     - ``CPU_WAIT``
     - RW
     - 16
     - ``[7:0]`` cycles a CPU op waits for a free cycle before it takes a bubble
   * - 0x01C
     - ``CPU_ADDR``
     - RW
     - 0
     - ``[15:0]`` word address
   * - 0x020
     - ``FILL_COUNT``
     - RW
     - 0
     - ``[15:0]`` words to fill
   * - 0x024
     - ``CPU_WDATA_LO``
     - RW
     - 0
     - Write data, word bits ``[31:0]``
   * - 0x028
     - ``CPU_WDATA_HI``
     - RW
     - 0
     - Write data, word bits ``[63:32]``
   * - 0x02C
     - ``CPU_RDATA_LO``
     - RO
     - 0
     - Read data, word bits ``[31:0]``
   * - 0x030
     - ``CPU_RDATA_HI``
     - RO
     - 0
     - Read data, word bits ``[63:32]``
   * - 0x040
     - ``REQUESTS``
     - RC
     - 0
     - Accepted requests, errors included
   * - 0x044
     - ``RAM_READS``
     - RC
     - 0
     - Words read from the array
   * - 0x048
     - ``RAM_WRITES``
     - RC
     - 0
     - Words written to the array, without the clear
   * - 0x04C
     - ``ERRORS``
     - RC
     - 0
     - Error responses
   * - 0x050
     - ``BUBBLES``
     - RC
     - 0
     - CPU bubbles

Counters marked RC are 32 bits, wrap around, and are cleared by a write of any value. An event is counted by the cycle after the response of the request that caused it, or by the cycle in which ``STATUS.BUSY`` falls for a CPU op, so a read whose access cycle is ``L + 2`` or more cycles after the last acceptance, with ``STATUS.BUSY`` at 0, includes every event. ``REQUESTS`` counts a request from the cycle after its acceptance. ``irq_o`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. ``INT_STATUS.REQ_ERROR`` reads 1 from the cycle after the error response, and ``INT_STATUS.APPLY_REFUSED`` and ``INT_STATUS.CMD_REFUSED`` from the cycle after the refused access.

Program registers
-----------------

The staging registers are read-write, reset to 0 and read back what you wrote. The active fields of program ``n`` are read-only copies at ``0x100 + 0x40 * n + (offset - 0x080)``, in the same order as the staging registers, for every program of the build. Addresses of programs that the build does not have are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x080
     - ``STAGE_REGION``
     - ``[0]`` ENABLE, ``[3:1]`` WIDTH (0 for 1 bit, 1 for 8, 2 for 16, 3 for 32, 4 for 64), ``[8:4]`` SIZE_LOG2, ``[24:9]`` BASE
   * - 0x084
     - ``STAGE_COND``
     - Condition 0 in ``[9:0]`` and condition 1 in ``[25:16]``, each ``[0]`` EN, ``[3:1]`` SEL_A, ``[6:4]`` SEL_B, ``[9:7]`` CMP
   * - 0x088
     - ``STAGE_ALU_LO1``
     - ``[3:0]`` OP, ``[6:4]`` SEL_A, ``[9:7]`` SEL_B, ``[13:10]`` TRUTH
   * - 0x08C
     - ``STAGE_ALU_LO2``
     - As ``STAGE_ALU_LO1``
   * - 0x090
     - ``STAGE_ALU_HI1``
     - As ``STAGE_ALU_LO1``
   * - 0x094
     - ``STAGE_ALU_HI2``
     - As ``STAGE_ALU_LO1``
   * - 0x098
     - ``STAGE_OUT``
     - ``[2:0]`` SEL, ``[6:3]`` TRUTH
   * - 0x09C
     - ``STAGE_K0``
     - Constant K0
   * - 0x0A0
     - ``STAGE_K1``
     - Constant K1

The register header for software is ``sw/tcms_salu_regs.h``.

Where requests meet
===================

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Requests on one entry, in consecutive cycles or further apart
     - Applied in acceptance order, each seeing the entry as the one before left it
   * - Requests on different entries of one word
     - Applied in acceptance order, each changing only its own entry
   * - Programs of one width whose regions overlap
     - They work on the same entries, in acceptance order
   * - A request and a CPU op on one word
     - Applied in the order in which they enter the pipeline
   * - ``CMD.APPLY`` and a request accepted in its access cycle
     - The request uses the old fields
   * - ``CMD.APPLY`` that moves no region, and a request accepted in the next cycle
     - The request uses the new fields
   * - A CPU command while ``STATUS.BUSY`` is 1
     - Refused
   * - A write to ``CPU_ADDR``, ``FILL_COUNT``, ``CPU_WDATA_*`` or ``CPU_WAIT`` while ``STATUS.BUSY`` is 1
     - Affects only later commands
   * - A write to an RC counter in a cycle in which it would increment
     - The counter reads 0 afterwards
   * - A W1C write to ``INT_STATUS`` in a cycle in which the same event occurs
     - The bit stays set

Measured figures
================

The testbench measures these figures exactly as defined here. Every SRAM access goes through the RAM wrapper ``tcms_ram_1r1w`` (ports ``re_i``, ``we_i``, ``clr_i``), every datapath pipeline register through ``tcms_pipe_reg`` (port ``en_i``) and every clock gate through ``tcms_clock_gate`` (port ``en_i``), so a testbench can count their enables by binding to these modules without knowing the rest of the design.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Requirement
   * - Requests per cycle
     - Accepted requests divided by the cycles from the first to the last acceptance, with ``req_valid_i`` always high, over 1,000,000 requests of random programs and Zipf 1.1 indices over the large build's entries, and over 1,000,000 requests on one entry
     - 1, with ``req_ready_o`` low only in CPU bubbles and ``APPLY`` windows
   * - Latency
     - Cycles from acceptance to response
     - Exactly ``L`` for every request, ``L`` at most 8
   * - CPU access under full load
     - Bubbles taken by one command, and cycles from its access cycle until ``STATUS.BUSY`` reads 0, with ``req_valid_i`` always high, for ``CPU_WAIT`` of 0, 1, 16 and 255
     - One bubble, completed within ``CPU_WAIT + L + 4`` cycles
   * - Reads and writes
     - ``RAM_READS``, ``RAM_WRITES`` and the wrapper's read and write enables over a workload, against the counts of `Memory reads and writes`_
     - 1,000,000 requests on one entry make one read and one write. On the random workload the counts equal those of the rules
   * - Idle
     - From 16 cycles after the latest of the last acceptance, the last APB access cycle, the cycle in which ``STATUS.BUSY`` fell and the end of the clear, until the next acceptance or APB transfer, with ``test_en_i`` low: no RAM wrapper enable (read, write or clear), no ``tcms_pipe_reg`` enable and no clock-gate enable in any cycle
     - Holds

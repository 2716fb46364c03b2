===============================
Titania-CMS LPM lookup interface
===============================

The LPM lookup finds the longest stored prefix that matches a key and returns that route's next hop. It accepts one lookup per clock and answers every lookup after the same fixed number of cycles. Routes are inserted, replaced, deleted and found by commands that you write through the APB4 registers, and the block carries them out in hardware while lookups keep flowing. Every command takes effect between two lookups, so each lookup sees the whole route set either before or after a command, never a part of it.

This document specifies everything that is visible at the ports and registers of ``tcms_lpm_top``. It is written so that you can build a reference model and tests from it alone.

Builds
======

A build is selected by the file list that you compile.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Formal
   * - File list
     - ``rtl/tcms_lpm_large.f``
     - ``rtl/tcms_lpm_small.f``
     - ``rtl/tcms_lpm_formal.f``
   * - Key width ``KW``
     - 64
     - 32
     - 12
   * - Length width ``LW``
     - 7
     - 6
     - 4
   * - Levels
     - 16
     - 8
     - 3
   * - Direct levels ``D``
     - 4 (levels 0 to 3)
     - 4 (levels 0 to 3)
     - 0
   * - Segments ``S``
     - 16
     - 4
     - 2
   * - Buckets per segment bank ``BN``, ways
     - 128, 8
     - 128, 8
     - 2, 2
   * - Node entries per segment
     - 2,048
     - 2,048
     - 8
   * - Buckets per route bank ``BR``, ways
     - 1,024, 8
     - 256, 8
     - 2, 2
   * - Route table entries
     - 16,384
     - 4,096
     - 8
   * - Clear rows ``R``
     - 128
     - 128
     - 2
   * - Latency ``L``
     - 8
     - 8
     - 8

The large build serves 64-bit keys, for IPv6 routes up to /64 or IPv4 routes behind a 32-bit tag such as a VRF number. The small build serves 32-bit IPv4 keys. The formal build exists for proofs and keeps the pipeline, the order rules and the insert rule of the other builds. Next hops are 16 bits in every build.

Ports
=====

All ports are synchronous to ``clk_i`` except ``rst_ni``, whose assertion is asynchronous.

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
     - Scan test enable. High opens every clock gate. Low in functional operation
   * - ``lkp_valid_i``
     - in
     - 1
     - Lookup request valid
   * - ``lkp_ready_o``
     - out
     - 1
     - Lookup request ready, from a register
   * - ``lkp_key_i``
     - in
     - ``KW``
     - Lookup key
   * - ``rsp_valid_o``
     - out
     - 1
     - Response valid
   * - ``rsp_hit_o``
     - out
     - 1
     - A route answered, the default route included
   * - ``rsp_default_o``
     - out
     - 1
     - The default route answered
   * - ``rsp_length_o``
     - out
     - ``LW``
     - Length of the answering route, 0 for the default route and for a miss
   * - ``rsp_next_hop_o``
     - out
     - 16
     - Next hop of the answering route, 0 for a miss
   * - ``paddr_i``
     - in
     - 12
     - APB4 address
   * - ``psel_i``
     - in
     - 1
     - APB4 select
   * - ``penable_i``
     - in
     - 1
     - APB4 enable
   * - ``pwrite_i``
     - in
     - 1
     - APB4 write
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes (ignored, every write writes all 32 bits)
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
     - Interrupt, level, active high

With ``test_en_i`` high every clock gate passes the clock in every cycle. The function does not change, because every gated register keeps its own enable, but the idle figure no longer holds.

Routes and keys
===============

A route is a prefix of length 0 to ``KW`` and a 16-bit next hop. The prefix is taken from the most significant end of the key, as in IP addresses, so a route of length ``n`` matches every key whose top ``n`` bits equal the route's top ``n`` bits. Key bits below a route's length are ignored when the route is inserted, deleted or found, and two routes are the same route when they have the same length and the same top ``length`` bits. The route of length 0 is the default route and matches every key.

A lookup answers with the longest stored route that matches its key. There is at most one such route, because a route set holds at most one route per prefix and length.

Lookups
=======

Acceptance and latency
----------------------

A lookup is accepted in a cycle in which ``lkp_valid_i`` and ``lkp_ready_o`` are both high. Its response is given in cycle ``t + L`` for a lookup accepted in cycle ``t``, with ``L = 8`` in every build. ``rsp_valid_o`` is high in exactly those cycles. The response has no ready, so you must take every response in its cycle. The other response outputs carry no meaning while ``rsp_valid_o`` is low.

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``rsp_hit_o``
     - ``rsp_default_o``
     - ``rsp_length_o``
     - ``rsp_next_hop_o``
   * - The longest matching route has length 1 or more
     - 1
     - 0
     - its length
     - its next hop
   * - Only the default route matches
     - 1
     - 1
     - 0
     - its next hop
   * - No route matches
     - 0
     - 0
     - 0
     - 0

``lkp_ready_o`` is low only in these cycles:

* while ``rst_ni`` is low, and during the clear after reset (see `Reset`_);
* during a ``CLEAR`` command (see `Command timing`_);
* in a bubble, a cycle that the block takes for one of its own ops (see `Command timing`_).

You may hold ``lkp_valid_i`` high or low in any cycle. The block does not require a lookup to stay on the port until it is accepted.

Order
-----

Lookups and the ops of commands enter one pipeline one at a time. A lookup enters in the cycle in which it is accepted. An op of a command enters in a cycle in which no lookup is accepted, as given in `Command timing`_. Every lookup result, every command result and every register value follows from applying the ops one at a time in the order in which they enter.

A command changes the route set with its last op, so at the ports:

* a lookup accepted before or in the APB access cycle of a command sees the route set without the command;
* a lookup accepted after the cycle in which the command completes (``STATUS.BUSY`` falls) sees it;
* a lookup accepted in between sees the one or the other, and once one lookup has seen the change every later lookup sees it.

Commands
========

A command is a write to ``CMD`` with ``OP`` set to one of the codes below. It takes its operands from ``CMD_KEY_LO``, ``CMD_KEY_HI``, ``CMD_LENGTH``, ``CMD_NEXT_HOP`` and ``UPDATE_WAIT`` in its APB access cycle, so later writes to these registers affect only later commands. The block carries out one command at a time.

.. list-table::
   :header-rows: 1

   * - OP
     - Command
     - Operands
     - Results
   * - 0
     - none
     - none
     - nothing happens, no error
   * - 1
     - ``INSERT``
     - key, length, next hop
     - ``ADDED``, ``REPLACED`` or ``FULL``
   * - 2
     - ``DELETE``
     - key, length
     - ``DELETED`` or ``NOT_FOUND``
   * - 3
     - ``FIND``
     - key, length
     - ``FOUND`` or ``NOT_FOUND``
   * - 4
     - ``LOOKUP``
     - key
     - ``DONE``
   * - 5
     - ``CLEAR``
     - none
     - ``DONE``
   * - 6, 7
     - reserved
     - 
     - refused

``INSERT`` adds the route with its next hop, or changes the next hop of the route when it is already stored (``REPLACED``). It is refused as ``FULL`` when the tables have no room for it, by the rule of `Insert placement`_. ``DELETE`` removes the route. ``FIND`` returns the route's next hop without changing anything. ``LOOKUP`` looks up its key exactly as a lookup from the port would, and puts the answer into ``RESULT`` instead of on the response port. ``CLEAR`` removes every route, the default route included. A command with the result ``FULL`` or ``NOT_FOUND`` changes nothing in any table.

A write to ``CMD`` is refused, with ``pslverr_o`` high in its access phase, when

* ``STATUS.READY`` is 0;
* ``STATUS.BUSY`` is 1;
* ``OP`` is 6 or 7;
* ``OP`` is 1, 2 or 3 and ``CMD_LENGTH`` is above ``KW``.

A refused command sets ``INT_STATUS.CMD_REFUSED`` and changes nothing else. ``OP = 0`` is never refused.

Results
-------

When a command completes, ``RESULT`` holds its outcome until the next command completes. ``CODE`` is always set. The other fields are set only when ``HIT`` is 1 and read 0 otherwise.

.. list-table::
   :header-rows: 1

   * - Command and outcome
     - ``CODE``
     - ``HIT``
     - ``DEFAULT``
     - ``LENGTH``
     - ``NEXT_HOP``
   * - ``INSERT`` of a new route
     - 1 ``ADDED``
     - 0
     - 0
     - 0
     - 0
   * - ``INSERT`` of a stored route
     - 2 ``REPLACED``
     - 1
     - 0
     - the command's length
     - the old next hop
   * - ``INSERT`` without room
     - 3 ``FULL``
     - 0
     - 0
     - 0
     - 0
   * - ``DELETE`` of a stored route
     - 4 ``DELETED``
     - 1
     - 0
     - the command's length
     - the deleted next hop
   * - ``DELETE`` or ``FIND`` of a route that is not stored
     - 5 ``NOT_FOUND``
     - 0
     - 0
     - 0
     - 0
   * - ``FIND`` of a stored route
     - 6 ``FOUND``
     - 1
     - 0
     - the command's length
     - its next hop
   * - ``LOOKUP``
     - 7 ``DONE``
     - as ``rsp_hit_o``
     - as ``rsp_default_o``
     - as ``rsp_length_o``
     - as ``rsp_next_hop_o``
   * - ``CLEAR``
     - 7 ``DONE``
     - 0
     - 0
     - 0
     - 0

Command timing
--------------

Let ``a`` be the APB access cycle of an accepted command and ``W`` the value of ``UPDATE_WAIT`` in that cycle. ``STATUS.BUSY`` reads 1 from cycle ``a + 1``.

``INSERT``, ``DELETE``, ``FIND`` and ``LOOKUP`` are carried out by ops: a probe, which reads the tables that the route concerns, and for an ``INSERT`` or ``DELETE`` that changes the tables, a write, which changes them. ``FIND`` is one probe and ``LOOKUP`` one lookup op. Every ``INSERT`` that is not refused has a write, also a ``REPLACED`` with the same next hop, and so has every ``DELETED``. An ``INSERT`` refused as ``FULL`` or a ``DELETE`` of a route that is not stored has no write. An op becomes pending, and enters the pipeline in the first cycle ``x``, from the cycle ``p`` in which it became pending, in which no lookup is accepted. If it has not entered by the end of cycle ``p + W``, ``lkp_ready_o`` is low in cycle ``p + W + 1``, and the op enters in that cycle. That cycle is a bubble. A cycle in which ``lkp_valid_i`` is low lets the op enter without a bubble.

* The first op is pending from ``p = a + 1``.
* The write of a command whose probe entered in cycle ``e`` is pending from ``e + L + 1``.

When the last op of a command has entered in cycle ``e``, ``RESULT`` holds the result, ``STATUS.BUSY`` reads 0 and ``INT_STATUS.CMD_DONE`` is set, all from cycle ``e + L + 1``. Under full load, with ``lkp_valid_i`` high in every cycle, a command with a write therefore completes in cycle ``a + 2W + 2L + 5`` and takes two bubbles, and every other command completes in cycle ``a + W + L + 3`` and takes one. The bound of the specification is ``2W + 2L + 8`` cycles from the access cycle.

``CLEAR`` holds ``lkp_ready_o`` low in cycles ``a + 2`` to ``a + R + 1``, and one row of its sweep enters in each of these cycles, with ``e = a + R + 1``. It completes from cycle ``a + R + L + 2``, within the specification's bound of ``R + L + 8`` cycles. Its cycles are not bubbles and are not counted in ``BUBBLES``. The ``R`` cycles are the rows of the deepest RAM tile, which every tile clears at once.

Insert placement
================

Tables
------

The route set is stored in these tables.

.. list-table::
   :header-rows: 1

   * - Table
     - Holds
   * - Default route
     - the route of length 0
   * - Direct level ``d`` (``d < D``)
     - one 30-bit bitmap for every possible stem of ``4d`` bits
   * - Hashed level ``j`` (``j >= D``)
     - node entries, each a stem of ``4j`` bits with its bitmap, in the segments that the level owns
   * - Route table
     - one entry for every route of length 1 or more: prefix, length and next hop

Lengths 1 to ``KW`` are grouped into levels of four: level ``j`` holds the lengths ``4j + 1`` to ``4j + 4``. A route of length ``n >= 1`` lies in level ``j = (n - 1) / 4`` (integer division) at offset ``o = (n - 1) mod 4``. Its stem is the top ``4j`` bits of its prefix, and ``v`` is the next ``o + 1`` bits of the prefix below the stem. Its node is the node of its level with its stem, and it sets bit ``2^(o+1) - 2 + v`` of that node's bitmap. The bitmap therefore holds bits 0 and 1 for offset 0, bits 2 to 5 for offset 1, bits 6 to 13 for offset 2 and bits 14 to 29 for offset 3.

A level holds a node for a stem exactly while at least one route of the level has that stem. ``NODES_j`` counts them.

Hashed tables
-------------

A segment and the route table are each two banks of buckets, and a bucket has a fixed number of ways that each hold one entry. An entry is placed by two indices, one into each bank. The entry's two candidate buckets are bucket ``b0`` of bank 0 and bucket ``b1`` of bank 1.

An ``INSERT`` of a route of length ``n >= 1`` that is not stored needs

* a route entry. Its candidates are the route table buckets of the route's hash (see `Hash functions`_). The entry goes into the candidate bucket with fewer valid entries, into bank 0 when both have the same number.
* in a hashed level, a node entry when the level holds no node for the route's stem. The level's segment for the stem and the two buckets in it follow from the node hash. The entry goes into the candidate bucket with fewer valid entries, into bank 0 when both have the same number.

The ``INSERT`` is refused as ``FULL`` when the route entry's two candidate buckets are both full, when it needs a node entry and both candidate buckets of the node are full, or when it needs a node entry and its level owns no segments (``COUNT = 0``). Both are checked before anything is written, so a refused ``INSERT`` changes nothing.

A ``DELETE`` frees the route entry, clears the route's bitmap bit and frees the node entry when its bitmap becomes empty. Routes in direct levels and the default route need no node entry, so an ``INSERT`` of them is refused only when the route table is full, and never for the default route. An ``INSERT`` of a stored route changes only its next hop and is never refused.

The way inside a bucket and the order of entries are not visible. Only the number of valid entries in each bucket decides a refusal, so a reference model predicts every ``FULL`` by keeping those numbers and the bank of every stored entry.

Hash functions
==============

Both hashes are standard reflected CRCs, started at ``0xFFFFFFFF`` and inverted at the end, over a message of ``KB + 1`` bytes, where ``KB = ceil(KW / 8)`` (8, 4 and 2 bytes). The first ``KB`` bytes are a masked key, as an unsigned number of ``KB`` bytes, least significant byte first. The last byte is a level or a length.

.. list-table::
   :header-rows: 1

   * - Hash
     - CRC
     - Masked key
     - Last byte
   * - Node hash of the stem of level ``j``
     - CRC-32 (polynomial ``0xEDB88320`` reflected, as zlib's ``crc32``)
     - the key with every bit below its top ``4j`` bits set to 0
     - ``j``
   * - Route hash of a route of length ``n``
     - CRC-32C (polynomial ``0x82F63B78`` reflected)
     - the prefix with every bit below its top ``n`` bits set to 0
     - ``n``

From the 32-bit CRC value ``c``, with ``BN``, ``BR`` and ``S`` from `Builds`_:

* node bucket ``b0 = c[log2(BN)-1:0]``, ``b1 = c[2 log2(BN)-1 : log2(BN)]``, segment bits ``h = c[2 log2(BN) + log2(S) - 1 : 2 log2(BN)]``, segment ``FIRST + (h & (COUNT - 1))`` with the level's ``RANGE`` fields;
* route bucket ``b0 = c[log2(BR)-1:0]``, ``b1 = c[2 log2(BR)-1 : log2(BR)]``.

Test vectors, with the key in hexadecimal:

.. list-table::
   :header-rows: 1

   * - Build
     - Key
     - Hash
     - ``c``
     - ``b0``, ``b1``, ``h``
   * - large
     - ``20010DB885A30000``
     - node, level 4
     - ``75229E22``
     - 34, 60, 10
   * - large
     - ``20010DB885A30000``
     - node, level 9
     - ``C7FE6D4F``
     - 79, 90, 9
   * - large
     - ``20010DB885A30000``
     - node, level 15
     - ``0813903A``
     - 58, 32, 14
   * - large
     - ``0123456789ABCDEF``
     - node, level 15
     - ``75F8D21C``
     - 28, 36, 3
   * - large
     - ``FFFFFFFFFFFFFFFF``
     - node, level 9
     - ``B39ABDF1``
     - 113, 123, 10
   * - large
     - ``20010DB885A30000``
     - route, length 1
     - ``498EEBA0``
     - 928, 954
   * - large
     - ``20010DB885A30000``
     - route, length 48
     - ``0F5DB123``
     - 291, 876
   * - large
     - ``0123456789ABCDEF``
     - route, length 64
     - ``208E831F``
     - 799, 928
   * - large
     - ``FFFFFFFFFFFFFFFF``
     - route, length 24
     - ``3B87106A``
     - 106, 452
   * - small
     - ``C0A80100``
     - node, level 4
     - ``DDDEE892``
     - 18, 81, 3
   * - small
     - ``0A000001``
     - node, level 7
     - ``A2A98A34``
     - 52, 20, 2
   * - small
     - ``C0A80100``
     - route, length 24
     - ``5456CD42``
     - 66, 205
   * - small
     - ``0A000001``
     - route, length 32
     - ``E78F6411``
     - 17, 100
   * - formal
     - ``ABC``
     - node, level 2
     - ``2EFEAEA4``
     - 0, 0, 1
   * - formal
     - ``ABC``
     - route, length 5
     - ``64E33373``
     - 1, 1

Level ranges
============

Every hashed level ``j`` owns a range of segments, given by ``FIRST`` and ``COUNT`` in ``RANGE_j``. ``COUNT`` is 0 or a power of two, and a level with ``COUNT = 0`` owns no segment and holds no node. After reset, the ``k``-th hashed level (``k = j - D``) owns segment ``k`` with ``COUNT = 1`` when ``k < S``, and no segment otherwise (``FIRST = 0``, ``COUNT = 0``). The large build's levels 4 to 15 own segments 0 to 11, and segments 12 to 15 are free. The small build's levels 4 to 7 own segments 0 to 3. The formal build's levels 0 and 1 own segments 0 and 1, and level 2 owns none.

A write to ``RANGE_j`` is taken only when all of these hold, and is otherwise refused with ``pslverr_o`` high in its access phase:

* ``STATUS.READY`` is 1 and ``STATUS.BUSY`` is 0;
* the level holds no node (``NODES_j`` reads 0);
* ``COUNT`` is 0 or a power of two;
* ``FIRST + COUNT`` is at most ``S``;
* the segments ``FIRST`` to ``FIRST + COUNT - 1`` are owned by no other level.

A refused write sets ``INT_STATUS.RANGE_REFUSED``, counts in ``RANGE_REFUSALS`` and changes nothing else. A taken write changes the range from the next cycle. Because the level is empty, lookups in flight find nothing in it under either range. ``CLEAR`` does not change the ranges.

Reset
=====

The block has one clock and one reset. The reset is asynchronous, and a low pulse that spans one rising edge of ``clk_i`` is enough. While ``rst_ni`` is low, ``lkp_ready_o``, ``rsp_valid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o`` are low, every register returns to its reset value, and a command in progress is abandoned. The contents of the tables are lost. While ``rst_ni`` is low the block makes no RAM access and enables no pipeline register or clock gate, also when ``clk_i`` keeps running.

Let cycle 0 be the cycle that ends with the first rising edge of ``clk_i`` after ``rst_ni`` rises. The block then clears every table with one sweep of ``R`` rows, which enter in cycles 1 to ``R``. ``lkp_ready_o`` is high from cycle ``R + 1``, and ``STATUS.READY`` reads 1 from cycle ``R + L + 1``. Commands and range writes are refused until then. ``pready_o`` is high from cycle 1, and the registers answer from then on, so a transfer whose setup phase falls in cycle 0 completes normally in cycle 1.

Registers
=========

The APB4 slave is 32 bits wide with 12 address bits. It completes every transfer with no wait state. An access to an address that is not in the tables completes with ``pslverr_o`` high, reads 0 and changes nothing. A write to a read-only register completes without error and changes nothing. A read of ``CMD`` returns 0. Bits that the tables do not define read 0 and ignore writes. ``pslverr_o`` is high only in the access phase of a transfer to an unmapped address, of a refused ``CMD`` write and of a refused ``RANGE_j`` write. Address bits ``[1:0]`` are ignored. ``prdata_o`` is 0 in every cycle that is not the access phase of a read.

Control, command and status
---------------------------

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
     - 0x4C504D00
     - Block identifier
   * - 0x004
     - ``PARAMS``
     - RO
     - per build
     - ``[7:0]`` ``KW``, ``[12:8]`` ``L``, ``[20:16]`` levels, ``[23:21]`` ``D``, ``[28:24]`` ``S``
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` READY (the clear after reset has finished), ``[1]`` BUSY (a command is in progress), ``[2]`` DEFAULT (the default route is stored)
   * - 0x00C
     - ``CMD``
     - WO
     - 0
     - ``[2:0]`` OP
   * - 0x010
     - ``INT_STATUS``
     - RW1C
     - 0
     - ``[0]`` CMD_DONE, ``[1]`` FULL, ``[2]`` NOT_FOUND, ``[3]`` CMD_REFUSED, ``[4]`` RANGE_REFUSED
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - 0
     - Same bits as ``INT_STATUS``
   * - 0x018
     - ``UPDATE_WAIT``
     - RW
     - 16
     - ``[7:0]`` cycles that an op waits for a free cycle before it takes a bubble
   * - 0x020
     - ``CMD_KEY_LO``
     - RW
     - 0
     - Key bits ``[31:0]``, of which the formal build keeps ``[11:0]``
   * - 0x024
     - ``CMD_KEY_HI``
     - RW
     - 0
     - Key bits ``[63:32]`` in the large build. Reads 0 in the other builds
   * - 0x028
     - ``CMD_LENGTH``
     - RW
     - 0
     - ``[6:0]`` length
   * - 0x02C
     - ``CMD_NEXT_HOP``
     - RW
     - 0
     - ``[15:0]`` next hop
   * - 0x030
     - ``RESULT``
     - RO
     - 0
     - ``[2:0]`` CODE, ``[4]`` HIT, ``[5]`` DEFAULT, ``[14:8]`` LENGTH, ``[31:16]`` NEXT_HOP
   * - 0x034
     - ``ROUTES``
     - RO
     - 0
     - ``[15:0]`` entries in the route table, so routes of length 1 or more

``INT_STATUS.CMD_DONE`` is set by every command that completes, ``FULL`` by an ``INSERT`` refused as ``FULL`` and ``NOT_FOUND`` by a ``DELETE`` or ``FIND`` with that result, all from the cycle in which the command completes. ``CMD_REFUSED`` and ``RANGE_REFUSED`` read 1 from the cycle after the refused access. ``irq_o`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. A W1C write to ``INT_STATUS`` in a cycle in which the same bit is set by an event leaves the bit set.

``STATUS.DEFAULT``, ``ROUTES``, ``NODES_j`` and ``SEGMENT_NODES_s`` change with the write op of a command, and read their final values from the cycle in which the command completes. A write to ``CMD_LENGTH`` keeps bits ``[6:0]`` in every build, so a length above ``KW`` can be written and is then refused by ``CMD``.

Counters
--------

Counters are 32 bits, wrap around, and are cleared by a write of any value. A write in a cycle in which the counter would increment leaves it at 0.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x040
     - ``LOOKUPS``
     - Lookups from the port
   * - 0x044
     - ``HITS``
     - Lookups from the port answered by a route of length 1 or more
   * - 0x048
     - ``MISSES``
     - Lookups from the port that no route answered
   * - 0x04C
     - ``DEFAULTS``
     - Lookups from the port answered by the default route
   * - 0x050
     - ``COMMANDS``
     - Accepted commands with ``OP`` 1 to 5
   * - 0x054
     - ``FULLS``
     - ``INSERT`` commands refused as ``FULL``
   * - 0x058
     - ``NOT_FOUNDS``
     - ``DELETE`` and ``FIND`` commands with the result ``NOT_FOUND``
   * - 0x05C
     - ``RANGE_REFUSALS``
     - Refused ``RANGE_j`` writes
   * - 0x060
     - ``BUBBLES``
     - Bubbles, the cycles in which ``lkp_ready_o`` is low for an op of a command other than ``CLEAR``

A lookup is counted from cycle ``t + L + 1``, so a read in that cycle or later includes it. A command is counted in ``COMMANDS`` from cycle ``a + 1``, and in ``FULLS`` or ``NOT_FOUNDS`` from the cycle in which it completes. A refused range write is counted from the cycle after its access, and a bubble from the cycle after it. Commands do not count in ``LOOKUPS``, ``HITS``, ``MISSES`` or ``DEFAULTS``.

Ranges and entry counts
-----------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x100 + 4j
     - ``RANGE_j``, for every hashed level ``j``
     - RW
     - ``[4:0]`` FIRST, ``[12:8]`` COUNT. Reset values in `Level ranges`_
   * - 0x200 + 4j
     - ``NODES_j``, for every level ``j``
     - RO
     - ``[15:0]`` nodes of level ``j``
   * - 0x300 + 4s
     - ``SEGMENT_NODES_s``, for every segment ``s``
     - RO
     - ``[11:0]`` node entries in segment ``s``

The addresses of direct levels in the ``RANGE`` block, and addresses past the last level or segment of the build, are unmapped. The register header for software is ``sw/tcms_lpm_regs.h``.

Where requests meet
===================

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - A lookup and a command on the same route
     - By the order of `Order`_
   * - A command while ``STATUS.BUSY`` is 1
     - Refused
   * - A write to an operand register or ``UPDATE_WAIT`` while ``STATUS.BUSY`` is 1
     - Affects only later commands
   * - A write to ``RANGE_j`` while ``STATUS.BUSY`` is 1, or while level ``j`` holds a node
     - Refused
   * - ``INSERT`` of a stored route
     - ``REPLACED``, the next hop changes, no count changes
   * - ``DELETE`` of the last route of a node
     - ``DELETED``, and the node entry is freed
   * - ``DELETE`` of a route under which a shorter route is stored
     - Lookups that matched the deleted route are answered by the shorter one
   * - ``CLEAR`` while lookups flow
     - Lookups accepted before its access cycle see the old route set, and lookups after its sweep see no route
   * - A write to a counter in a cycle in which it would increment
     - The counter reads 0 afterwards
   * - A W1C write to ``INT_STATUS`` in a cycle in which the same event occurs
     - The bit stays set

RAM reads
=========

Every table RAM sits behind the RAM wrapper ``tcms_ram_1r1w`` (ports ``re_i``, ``we_i``, ``clr_i``). A bank of a segment is ``NC`` wrapper instances side by side, a bank of the route table ``RC`` instances, and each direct level one instance. The default route is a register. Each wrapper instance enables one RAM tile per read.

.. list-table::
   :header-rows: 1

   * - Build
     - ``NC``
     - ``RC``
   * - Large
     - 12
     - 12
   * - Small
     - 8
     - 8
   * - Formal
     - 2
     - 2

A level holds nodes when ``NODES_j`` is above 0 in the route set that the op sees. Each op raises ``re_i`` of exactly these instances, each for one cycle:

* a lookup, from the port or of a ``LOOKUP`` command: one instance of every direct level that holds nodes, all ``2 NC`` instances of the addressed buckets of every hashed level that holds nodes, and all ``2 RC`` instances of the route hash's two buckets when a route of length 1 or more matched;
* a probe of a route of length ``n >= 1`` in level ``j``: the one instance of level ``j`` when it is a direct level that holds nodes, or the ``2 NC`` instances of the stem's two buckets when it is a hashed level that holds nodes, and the ``2 RC`` instances of the route's two buckets;
* a probe of the default route, a write op and a row of a clear: none.

Measured figures
================

The testbench measures these figures as defined here. Every RAM access goes through ``tcms_ram_1r1w``, every wide pipeline register through ``tcms_pipe_reg`` (port ``en_i``) and every clock gate through ``tcms_clock_gate`` (port ``en_i``), so a testbench can count their enables by binding to these modules without knowing the rest of the design.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
     - Requirement
   * - Lookups per cycle
     - Accepted lookups divided by the cycles from the first to the last acceptance, with ``lkp_valid_i`` always high, over 1,000,000 lookups of random keys against a table of realistic routes, on the large and small builds
     - 1, with ``lkp_ready_o`` low only in bubbles and clears
   * - Latency
     - Cycles from acceptance to response
     - Exactly ``L`` for every lookup, ``L`` at most 16
   * - Hitless update
     - With an ``INSERT`` or ``DELETE`` every 64 cycles under full lookup load, every lookup equals the model on one side of each command by the rule of `Order`_, and the bubbles
     - Two bubbles per command with a write, one per other command
   * - Command time
     - Cycles from the access cycle of a command until ``STATUS.BUSY`` reads 0, with ``lkp_valid_i`` always high, for ``UPDATE_WAIT`` of 0, 1, 16 and 255
     - Within ``2W + 2L + 8`` for ``INSERT``, ``DELETE``, ``FIND`` and ``LOOKUP``, within ``R + L + 8`` for ``CLEAR``
   * - Table sizes
     - Routes stored by filling the tables
     - Large: 16,384 route entries, 16 segments of 2,048 node entries. Small: 4,096 route entries, 4 segments of 2,048
   * - Fill
     - Share of the table's entries stored at the first ``FULL``, for random routes of one length, with the range setup stated by the test
     - At least 70% of the route table, with the level owning enough segments. At least 70% of a level's node entries, with the level owning at most 8 segments (large) or 2 (small)
   * - Reads
     - Wrapper read enables against the rule of `RAM reads`_ on the random workload
     - Equal
   * - Idle
     - From 16 cycles after the latest of the last acceptance, the last APB access, the completion of the last command and the end of the clear after reset (``STATUS.READY`` reads 1), until the next acceptance or APB transfer, with ``test_en_i`` low: no ``tcms_ram_1r1w`` enable (read, write or clear), no ``tcms_pipe_reg`` enable and no ``tcms_clock_gate`` enable in any cycle
     - Holds

==================================
Titania-CMS LPM lookup design guide
==================================

This guide describes how ``tcms_lpm_top`` is built. What the ports and registers do is specified in the LPM lookup interface specification, and this guide does not repeat it.

Algorithm
=========

Lengths 1 to ``KW`` are grouped into levels of four. A node of level ``j`` is named by its stem, the top ``4j`` bits of a prefix, and holds a 30-bit bitmap of the routes under that stem at the level's four lengths. A lookup probes every level at once with the key's own stem, and in each level the node's bitmap bits picked by the key's next four bits give the longest route of that level that matches. The deepest level with a match gives the matched length, and a second probe reads the route table with the key cut to that length and returns the next hop. The levels carry no pointers between them, so they are independent tables that are read in parallel, a route uses at most one node and one route entry, and a command changes at most one node entry and one route entry.

Direct levels 0 to 3 hold one bitmap per possible stem, two bitmaps to a 64-bit RAM word. The hashed levels keep node entries in segments, each a two-bank table with one bucket per RAM word. A level owns a range of segments, and a stem's segment is picked by hash bits within that range. The route table is one two-bank table. The default route is a register.

Entries
=======

A node entry holds a valid bit, the stem as key bits ``[KW-1:4]`` with the bits below the stem 0, and the bitmap. A route entry holds a valid bit, the prefix with the bits below its length 0, the length and the next hop. Each entry starts on a 32-bit half of a RAM word and takes whole halves (three in the large build, two in the others), so the engine writes one entry with the RAM wrapper's half mask and never needs the rest of the bucket. A bucket's ways lie from bit 0 upwards. This costs 16 more tiles in the large build's route table than packed entries would (192 against 176), and saves carrying and muxing whole buckets of 768 bits between the segments and the engine.

Pipeline
========

Every op enters in one cycle ``t`` and moves one stage per cycle. The stages and the cycle in which each does its work:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
     - Unit
   * - ``t``
     - entry
     - the slot choice: the port's lookup when one is accepted, else the engine's op
     - top
   * - ``t + 1``
     - I
     - input register ``op_i``; node CRC of every hashed level, segment numbers
     - top, hash
   * - ``t + 2``
     - H
     - ``op_h`` and the hashes; read, write and clear selects of every direct level and segment
     - direct, segment
   * - ``t + 3``
     - N
     - RAM reads, writes and clear rows of the direct levels and segments, from registers
     - direct, segment
   * - ``t + 4``
     - C
     - ``op_c`` and the RAM data; tag compares and bitmap matches
     - direct, segment
   * - ``t + 5``
     - P
     - ``op_p`` and the level results; default route read and written; deepest level, length, route tag and route CRC
     - direct, match
   * - ``t + 6``
     - R
     - route RAM reads, writes and clear rows
     - route
   * - ``t + 7``
     - T
     - route RAM data; route tag compares, next hop, result register
     - route
   * - ``t + 8``
     - O
     - result on the response port, to the engine and to the counters
     - top, engine, registers

A table is read and written only in its own stage (N or R), one op holds each stage, and an engine op takes a slot in which no lookup enters, so no RAM word is read and written on one edge, and every op sees the writes of the ops ahead of it and none of those behind.

The top holds the op records ``op_i``, ``op_h``, ``op_n``, ``op_c`` and ``op_p``. Each is a kind in a reset flop and a key, length and clear row in a gated ``tcms_pipe_reg`` that loads only when a valid op moves into it. The units keep their own stage registers for what they add, and outputs named as registered in a unit's ports come from flops.

Engine ops
==========

The engine's op is offered on ``op_valid_o`` and ``op_o`` and enters in every cycle in which it is offered and ``accept_i`` is low. ``hold_o`` asks the top to hold ``lkp_ready_o`` low in the next cycle. The engine raises it for a route command's op that has waited ``UPDATE_WAIT`` cycles without entering and does not enter in this cycle, and for every cycle before a clear row. The ready register loads ``!hold_o``.

A probe carries the command's key and length. In stage H the hash unit gives the node hash of the command's level, and only the segment that owns that level's stem reads, or the direct level's word. In stage P the match unit takes the command's length in place of the deepest match, so the route hash of the probe comes from the same CRC as that of a lookup. The segments' probe outputs (valid ways of both buckets, the way that holds the stem, its bitmap) are zero in every segment that did not read, and the engine takes their OR in stage P. The route unit's result of the probe gives the valid ways of both route buckets and the way of the route. For a probe of length 1 or more its hit says whether that route is stored, and the default route never answers it. A probe of length 0 gets the default route's valid bit and next hop.

The write op carries the same key and length, so it reaches the same buckets. The entries, banks and ways that it writes are in ``write_o``, which the engine holds steady from the decision until the write op has passed stage R. The engine builds the write in the cycle in which the probe's result arrives and offers the write op from the next cycle.

The engine changes the node counts, the level-active flags, the segment and route counts and the default-route flag at the end of the cycle in which its write op is in stage H, so the op right behind the write sees the new flags in H and the op right ahead sees the old ones. A level whose flag is low is not read, and its buckets count as empty for a probe. ``CLEAR`` zeroes the counts when its first row passes stage H.

Clear
=====

A clear row is an op of its own. It raises ``clr_i`` of every RAM wrapper of the direct levels and segments in stage N and of the route table in stage R with its row number, so the whole sweep takes as many ops as the deepest tile has rows. The default route is cleared by row 0 in stage P, where it is also read and written, so it needs no copy in the stage registers. After reset the engine offers rows from the first cycle after the first rising edge, so no RAM, register or gate is enabled while reset is held.

Power
=====

Only the addressed buckets' wrappers are enabled, and a wrapper enables only the tile of its addressed row. A level that holds no nodes is not read, a segment is read only when its owner level's stem selects it, and the route table is read only when a level matched or for a probe. Every wide pipeline register sits behind ``tcms_pipe_reg`` with a clock gate whose enable covers the register's own enable, and ``test_en_i`` drives every gate's test enable.

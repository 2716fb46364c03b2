=======================================
Titania-CMS stateful stage design guide
=======================================

The stateful stage is one in-order pipeline on one clock. A request enters through the input register, is decoded against its program, compares its word with the ops ahead of it, reads the SRAM unless an op ahead will supply its field, runs its action in one cycle and writes its word back. Every op that could change the word it needs is at most three cycles ahead, and the stage forwards from each of them, so no dependence costs a cycle. CPU operations travel the same pipeline as ops of their own. The behaviour at the ports is specified in the stateful stage interface. This guide describes how the RTL in ``rtl/salu/`` produces it.

Units
=====

All units are instantiated in ``tcms_salu_top``. The types they exchange are in ``tcms_salu_pkg`` and the sizes of each build in its ``tcms_salu_cfg_pkg``. ::

     req_*  --> input register --+                       +--> rsp_*
                                 v                       |
     APB --> tcms_salu_regs --> tcms_salu_decode (D) --> tcms_salu_hazard (R)
               ^   |   ^          ^                        |  read enable
               |   |   |          | CPU op                 v
               |   |   +---- tcms_salu_access        tcms_salu_array
               |   |              ^                        |  read data
               |   |              | CPU done               v
               |   +---------> tcms_salu_execute (M, X, W, H) --> write
               +--------------- events, read data

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``tcms_salu_top``
     - Ports, input register, ready register, stage records between units
   * - ``tcms_salu_decode``
     - Active program table, ``APPLY`` checks and copy, region window, word address, field offset and mask, errors, operand truncation (stage D)
   * - ``tcms_salu_hazard``
     - Word and field compares against the ops in M, X and W, read skip, forward selects (stage R)
   * - ``tcms_salu_array``
     - One ``tcms_ram_1r1w`` wrapper of 128 x 64 tiles, clear after reset, read and write events
   * - ``tcms_salu_execute``
     - Candidate word and field (M), the loop (X), write decision, write combining and response (W), history register H
   * - ``tcms_salu_alu``
     - Two condition units, four predicated ALUs at every width (inside X)
   * - ``tcms_salu_result``
     - Output select with its truth table (inside W)
   * - ``tcms_salu_access``
     - CPU commands and fill words, entry into D, bubbles, busy and read data
   * - ``tcms_salu_regs``
     - APB4 slave, staging copy, CPU command registers and refusals, counters, status, interrupt

Only the generic wrappers are shared with the sketch: ``tcms_ram_1r1w``, ``tcms_clock_gate`` and ``tcms_pipe_reg``.

Pipeline
========

A request accepted in cycle ``t`` sits in the input register in cycle ``t + 1``, its D cycle ``e``. It is in R in ``e + 1``, M in ``e + 2``, X in ``e + 3`` and W in ``e + 4``, and its response leaves the response register in ``e + 5 = t + 6``. An op occupies each stage for exactly one cycle, and nothing in the pipeline stalls, so the latency is the same for every request.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - D
     - Program fields of the request's program, word address ``base + (index >> log2(entries per word))``, field offset and mask, error checks, operands and constants truncated to the operation width. A CPU op from the access unit takes D in a cycle with no request in the input register.
   * - R
     - Compares of the op's word, offset and width with the ops in M, X and W. The read skip and the forward selects for M and X are registered here. The tile read is issued when needed.
   * - M
     - Tile read data. The candidate word is the first on the op's word of the op in X (only when its new word was known in D), the op in W, H, the read data. The candidate field is extracted from it by the offset.
   * - X
     - The field select, ``tcms_salu_alu``, and the insert of the new field into the base word.
   * - W
     - Changed-half compare, write decision, tile write, ``tcms_salu_result``, response register, CPU read data.
   * - H
     - The new word of the source that left W in the cycle before, with a valid bit.

The loop
--------

The one dependent loop runs from the W register through the field select of X, the operand selects, compares and ALUs of ``tcms_salu_alu``, the truth tables and the predicated select back into the W register. Two requests in a row on one entry are the common case of a counter, so this loop must close in one cycle. Every select on it (``field_from_w``, ``base_from_w``, the opcode, operand and width decodes) comes from a register set a cycle earlier. The ALU forms every opcode's result in parallel and picks one with a one-hot select, takes saturation from the carry or borrow at the operation width, and turns a signed compare into an unsigned one by flipping the sign bit at that width. The extract in M and the insert after the ALU stay off the loop: the insert merges the new field, replicated across the word for its width, into the base word under the mask computed in D.

Forwarding
----------

A read issued in R sees every write made at an earlier edge, but not one made at the same edge. The sources of an op in R are therefore the ops in M, X and W (distances 1, 2 and 3), and H holds the distance-3 op's word by the time the op reaches M. R skips the tile read when a source will supply the field: a source on the same word at distance 2 or 3, a known-word op (WRITE, READ_CLEAR, fill word) on the same word at distance 1, or a request on the same field at distance 1. A request at distance 1 on another field of the same word supplies only the base word, so the read is still made and the candidate field comes from it. Because regions that overlap share one width, two requests on one word either share a field or have disjoint fields, and these rules are exact.

Error ops and CPU reads change no word and are never sources. The hazard unit keeps its own short record of the words of the sources in X and W, so it needs no feedback from the execute unit.

Writes
------

W writes a word only when its halves have a change: a request whose lo or hi half differs from the old value, a READ_CLEAR of a nonzero word, every WRITE and fill word, or a change inherited from the op before. When the op in X is a request that makes an access on the same word, W does not write and passes its changed halves to that request as pending, so a run of requests on one word makes one write at its end. The tile then still holds the word before the run, so the write mask covers only the halves that changed during the run. The RAM wrapper and the hazard unit both assert that no word is read and written at one edge, which the distance-3 rule guarantees.

CPU operations
==============

The registers unit checks a command in its APB access cycle and passes an accepted one to the access unit, which holds one command at a time. Each word waits in the access unit until a cycle without an accepted request, and enters D in the next cycle. A wait counter, with the limit taken from ``CPU_WAIT`` at the command, lowers ready for one cycle when every cycle of the wait had an acceptance. With a limit of 0 the bubble is decided in the access cycle itself, from the command. Execute reports each CPU op in its W cycle with the old word, and the access unit registers the read data and drops busy at the edge after the last word.

Program changes
===============

The staging copy lives in the registers unit. An ``APPLY`` is checked combinationally in its access cycle against the active table (codes, range, overlap with every enabled program of another width), so ``PSLVERR`` can be given in that cycle. The copy into the table is made at the end of the next cycle, after the request accepted in the access cycle has been decoded with the old fields. A region change raises ``stall_o`` for the access cycle and the two after it, which keeps ready low in the three cycles that the specification gives, so no requests of the old and new region meet in one forwarding window.

Reset and clear
===============

Every valid bit, counter and control register is reset asynchronously, and no payload register needs a reset because its valid bit guards it. A stage held in reset with its clock running makes no tile access at all. The array unit starts the clear with its own reset flop (``clear_q``), which is set at the first edge after the release. From the next edge on, the wrapper's clear zeroes one word address in every tile per cycle, for ``ClearCycles`` cycles (128, or the words of the formal build). Ready and ``STATUS.READY`` rise together at the edge that clears the last address, which is edge 129 after the release (edge 9 in the formal build), and the registers unit refuses CPU commands until then.

Power
=====

A tile is enabled only in a cycle in which it is read or written, and only the addressed tile. Forwarded fields make no read, a run of requests on one word makes one write, and an unchanged word makes none. The wide registers sit on eleven clock gates (the input register, the D, M, X and W stage records, H, the response register, the program table, the staging and command registers, the counters and the CPU data), each enabled only when a new value arrives, and every register behind a gate keeps its own enable. ``test_en_i`` drives every gate's test enable.

Assertions
==========

Each unit carries concurrent assertions through ``tcms_assert.svh``: known control outputs, the fixed latency and the order of ops through the pipeline, exclusive forward selects and the position of every forward source, no same-word read and write at one edge, writes only from sources, no CPU op in D beside a request, the bubble and entry rules of the access unit, and no array access before the clear has finished. Cover points mark every forward path and every write-combining case.

Synthesis
=========

``make synth-salu`` synthesizes the large build at 2.5 ns at the ASAP7 slow corner with the tiles as macros. The figures are in the README.

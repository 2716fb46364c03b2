========================================
Titania-CMS stateful stage formal proofs
========================================

SymbiYosys checks the stateful stage (``tcms_salu_top``) of the formal build against a sequential model. The formal build has 8 words, two programs and the pipeline, latency and field rules of the other builds (see the stateful stage interface, section "Builds"). The harness ``formal/salu/tcms_salu_formal.sv`` instantiates the stage as ``u_dut`` beside the model ``formal/salu/tcms_salu_ref.sv``, drives the request port from free solver inputs and the APB port from a small sequencer whose choices are free, and checks that every response, the CPU read data and the array equal the model's.

Running the proofs
==================

``make formal`` runs the tasks of ``formal/salu/tcms_salu.sby`` that are listed in ``SALU_FORMAL_TASKS`` after the update core's tasks, and then every task of ``formal/salu/tcms_salu_props.sby`` whose ``[tasks]`` line carries the tag ``ci``. You can name the latter with ``SALU_PROPS_TASKS`` instead. A missing props file, or one with no such task, counts as one failed task. The three sby runs follow one another, each on ``FORMAL_JOBS`` jobs, and together stop at ``FORMAL_LIMIT``. Every task stops at its own timeout, counts as one task in the closing count and in ``FORMAL_COUNTS``, and fails if it fails, is undecided, times out or leaves no status. The work folders are ``build/formal/tcms_salu_<task>`` and ``build/formal/tcms_salu_props_<task>``.

To run only the stage's tasks, clear the core's list:

.. code-block:: text

   make formal FORMAL_TASKS= SALU_FORMAL_TASKS="order cover"

``make formal-deep`` runs the stage's deeper tasks of ``SALU_FORMAL_DEEP_TASKS`` after the core's.

The model
=========

The model was written from the stateful stage interface. It is synthesizable and keeps its own state:

* its own copies of the staging registers, ``CPU_ADDR``, ``FILL_COUNT`` and ``CPU_WDATA_*``, taken from the APB writes that it sees;
* its own program table, written by every ``APPLY`` that its own checks accept (program number, width, size, reserved codes, region end and overlap with enabled programs of another width);
* its own array of 8 words, cleared in reset;
* its own CPU command state: busy, the pending word, the fill address and count, and the read data, with the busy flag and read data changing in the cycle the interface gives.

It applies the ops one at a time. A request is applied in its acceptance cycle with the program table of that cycle, so a request accepted in an ``APPLY``'s access cycle uses the old fields. A CPU word is applied in the first cycle, from the cycle after the command's access cycle or after the previous word, in which no request is accepted. Every op is therefore applied exactly one cycle before it enters the pipeline, in the order in which the ops enter. The model decides the word, the error and the entry's place in the word itself, with the word seen as an array of 1-, 8-, 16-, 32- or 64-bit entries, and it extracts and inserts the entry the same way.

For the action of one request (conditions, ALUs and output select) the model instantiates the stage's own datapath modules, ``tcms_salu_alu`` and ``tcms_salu_result``, on its own operands: the old halves from its array, the program fields from its table, and the operands and constants cut to the operation width by the model. The proofs therefore do not check the ALU functions. These are checked against the independent action functions of the reference model by the datapath testbench (``salu_alu_*`` tests). The model masks the new lo half to the operation width before it is stored or selected.

The model reads one signal of the stage: ``STATUS.READY`` (the array unit's ready), for its check of CPU commands. Everything else it takes from the ports.

Stimulus
========

Reset is asserted in step 0 only. Every register without a reset starts with an arbitrary value, the flop array of the formal build included, so a READ of a word that no op has written checks the clear after reset. ``test_en_i`` is 0.

.. list-table:: Inputs and their rules
   :header-rows: 1

   * - Input
     - Rule
   * - ``req_valid_i``, ``req_index_i``, ``req_prog_i``
     - Free from step 1. Every 9-bit index and every program number 0 to 7.
   * - ``req_a_i``, ``req_b_i``
     - Sign-extended from their low 3 bits (``OperandBits``), so each is one of 0 to 3 or 2^32 - 4 to 2^32 - 1. Both ends of every operation width are reachable.
   * - APB
     - The sequencer starts a transfer in any cycle in which none is in progress, holds it through its access phase until ``pready_o``, and picks one of the registers below with free data.

.. list-table:: Registers the sequencer writes
   :header-rows: 1

   * - Register
     - Data
   * - ``STAGE_REGION``
     - ``ENABLE``, ``WIDTH`` (all 8 codes) and ``SIZE_LOG2`` free, ``BASE`` 0 to 15
   * - ``STAGE_COND``, ``STAGE_ALU_*``, ``STAGE_OUT``
     - Every defined bit free, reserved codes included
   * - ``STAGE_K0``, ``STAGE_K1``, ``CPU_WDATA_LO``, ``CPU_WDATA_HI``
     - Sign-extended from 3 bits
   * - ``CMD``
     - ``OP`` (all 8 codes) and ``PROG`` free
   * - ``CPU_ADDR``, ``FILL_COUNT``
     - 0 to 15
   * - ``CPU_WAIT``
     - 0 to 3 (the reset value 16 stays until the first write)
   * - ``CPU_RDATA_LO``, ``CPU_RDATA_HI``
     - Read only

Other registers are not read or written by the sequencer. Out-of-range addresses, bases and counts, reserved codes and refused commands are all reachable.

Properties
==========

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``ResponseValid_A``
     - ``rsp_valid_o`` is high exactly when the model expects a response, 6 cycles after each acceptance.
   * - ``ResponseError_A``, ``ResponseResult_A``, ``ResponsePred_A``
     - Every response's error flag, result and predicate equal the model's.
   * - ``ReadData_A``
     - In every cycle the value behind ``CPU_RDATA_HI`` and ``CPU_RDATA_LO`` equals the model's read data.
   * - ``ReadDataPort_A``
     - Every APB read of ``CPU_RDATA_LO`` or ``CPU_RDATA_HI`` returns the model's half.
   * - ``Busy_A``
     - ``STATUS.BUSY`` equals the model's busy flag in every cycle.
   * - ``CmdRefused_A``
     - ``pslverr_o`` in the access cycle of every ``CMD`` write equals the model's refusal (``APPLY``, CPU commands and reserved codes).
   * - ``ArrayWord_A``
     - After the clear, every word of the tile equals the model's word when no source on that word entered the pipeline in this cycle or the four before it. A source entering in cycle ``e`` is written at the end of its W cycle ``e + 4``, or by the last request of its write-combined run, so the tile can lag the model only inside that window.
   * - ``AluInputs_A``
     - Every request in the X stage gives ``tcms_salu_alu`` the action, old lo and old hi that the model gave its own instance four cycles earlier.
   * - ``RegisterState_A``
     - The stage's staging registers, CPU command registers and program table equal the model's. The stage copies an accepted ``APPLY`` one cycle after its access cycle, so in that cycle the copied program is compared with the staging registers.

The harness has one more property, proved by its own task on a separate instance of ``tcms_salu_alu`` with free inputs:

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - ``AluFits_A``
     - When the operands, constants and old lo are within the operation width, and the old hi is 0 below width 64, the new lo is within the operation width and the new hi is 0 below width 64.

The tasks of ``make ci`` compare the array through CPU reads, by ``ReadData_A``: every READ and READ_CLEAR returns the model's word. ``ArrayWord_A`` compares it through the stage's tile as well, the flop array inside ``tcms_ram_1r1w`` (``u_dut.u_array.u_ram.g_flops.mem_q``), in ``lemmas_deep``.

Three assumptions spare the solver work that it would otherwise repeat in every step. None of them can exclude a trace of the stage and model:

* ``AluConsistent_M`` and ``ResultConsistent_M``: the stage's ``tcms_salu_alu`` in X and ``tcms_salu_result`` in W give the same outputs as the model's instances whenever their inputs are equal. Both modules are combinational and the instances are of the same RTL, so this holds in every trace (``AssumeConsistent``).
* ``AluFits_M``: the stage's ALUs in X keep their results within the operation width when their inputs are within it. This is ``AluFits_A``, proved for every input by the ``alu_fit`` task (``AssumeAluFit``).

``AluInputs_A`` and ``RegisterState_A`` are lemmas. The harness also assumes that each held in every step up to two steps before the current one (``AssumeLemmas``), so that the solver can take older values from them. That assumption cannot hide a failure in a bounded proof, because the first step in which a property fails is still reached with the property holding before it. It is two steps behind because the formal flow evaluates assumptions one step early, and one step behind would reach the step being checked.

Tasks
=====

The depth of a bounded proof is the number of steps checked, step 0 being the reset. The clear of the 8 words starts on the first edge after reset, and ``ClearDone_C`` shows that ``STATUS.READY`` and ``req_ready_o`` are first high in step 11, so the first request can be accepted in step 11 and its response falls in step 17. The clear cannot be skipped, because the proofs start from the reset. Register transfers can start in step 1, so the solver stages and applies programs during the clear at no extra depth.

.. list-table:: Tasks run by ``make formal`` (in ``make ci``)
   :header-rows: 1

   * - Task
     - Properties
     - Engine
     - Depth
     - CPU (s)
     - Result
   * - ``order``
     - ``ResponseValid_A``, ``ResponseError_A``, ``ResponseResult_A``, ``ResponsePred_A``, ``ReadData_A``, ``ReadDataPort_A``, ``Busy_A``
     - smtbmc bitwuzla
     - 19
     - 305
     - pass
   * - ``refusal``
     - ``CmdRefused_A``
     - smtbmc bitwuzla
     - 15
     - 78
     - pass
   * - ``alu_fit``
     - ``AluFits_A``
     - smtbmc bitwuzla
     - 2
     - 4
     - pass
   * - ``cover``
     - every cover point is reached
     - smtbmc yices
     - 22
     - 33
     - pass, all 7 reached

CPU time is the process time that SymbiYosys reports for each task, front end included, from one run of ``make formal FORMAL_TASKS= FORMAL_JOBS=1`` on the shared eight-core machine at a load average of 5 to 8 from other work (``alu_fit`` and ``cover`` from runs of their own). The four tasks took 410 s of CPU time and 404 s of wall time together, one after another on one job slot, which is how they run in ``make ci`` on two cores.

Every task stops at 1,200 s. The timeout counts from the start of the sby run, so it includes any wait for a job slot.

.. list-table:: Deeper tasks of ``make formal-deep`` (outside ``make ci``)
   :header-rows: 1

   * - Task
     - Properties
     - Stimulus
     - Depth
   * - ``lemmas_deep``
     - ``AluInputs_A``, ``RegisterState_A``, ``ArrayWord_A``
     - free
     - 18
   * - ``order_deep``
     - every property except ``CmdRefused_A``
     - free
     - 22
   * - ``pairs_deep``
     - every property except ``CmdRefused_A``
     - at most 2 requests
     - 22
   * - ``three_deep``
     - every property except ``CmdRefused_A``
     - at most 3 requests
     - 20

None of the deep tasks was run to its end (see "What is not proved").

What the order window holds
---------------------------

The ``order`` task checks steps 0 to 18. Its window holds the responses of requests accepted in steps 11 and 12, so a request that depends at distance 1 on the request before it, on the same field or on another field of the same word, and an error response. It holds the read data of a READ or READ_CLEAR whose command is accepted in step 11 and which enters in step 13, behind a request of step 11 on the same word, so the array is checked through a CPU read after a request has changed it. It holds ``STATUS.BUSY`` for every command accepted up to step 17, fills and CPU bubbles included, and programs staged and applied during the clear, so the requests of steps 11 and 12 run with a program whose first ``APPLY`` moved its region.

Covers
======

The ``cover`` task runs with free input and no order checks. Each cover point names the step in which its check falls (for a request, its response).

.. list-table:: Cover points of the ``cover`` task
   :header-rows: 1

   * - Cover point
     - Reached when
     - First step
   * - ``ClearDone_C``
     - ``STATUS.READY`` is first high
     - 11
   * - ``RegionMove_C``
     - an accepted ``APPLY`` moves a region after the clear
     - 11
   * - ``RequestChecked_C``
     - a response without error
     - 17
   * - ``CpuRead_C``
     - the read data of a READ or READ_CLEAR is due
     - 18
   * - ``FillWord_C``
     - a fill word has passed W
     - 18
   * - ``CombinedRun_C``
     - the response of the third of three requests that change one word in consecutive cycles, with the tile written once, in the third request's W cycle
     - 19
   * - ``Distance4_C``
     - the response of a request four cycles behind a source on its word, with no source on that word between
     - 21

A window of depth ``N`` holds a cover point whose first step is below ``N``. The ``order`` task's window (19) therefore holds ``ClearDone_C``, ``RegionMove_C``, ``RequestChecked_C``, ``CpuRead_C`` and ``FillWord_C``, but neither a write-combined run of three requests nor a dependence at distance 4. No op in that window reads back a fill word, so for fills it checks only ``STATUS.BUSY``.

Restrictions
============

* Operands, constants and CPU write data are sign-extended from 3 bits. Carries, saturation and signed compares are reached at both ends of every width, but not with arbitrary 32-bit values.
* Region bases are 0 to 15, CPU addresses and fill counts 0 to 15, and ``CPU_WAIT`` 0 to 3 or its reset value. These cover every word, every out-of-range case and the bubble, but not long waits.
* Requests, CPU commands and program changes are otherwise free, and no task of ``make ci`` bounds their number. The deep tasks ``pairs_deep`` and ``three_deep`` accept at most two and three requests in the whole run (``RequestLimit``).

What is not proved
==================

* Depth. The aim was a depth that holds a dependence at distance 4 (22) and a write-combined run of three requests (20). With free input the ``order`` task reaches 19, so its window holds dependences at distance 1 only, and dependences at distances 2 to 4, write combining, H forwarding and a request after a region move under traffic are proved by no task of ``make ci``. The stage's top-level tests cover them in simulation, with the same checks bound to the stage (see "Properties in simulation").
* Attempts at depth 22, with free input and bitwuzla. Every property, with the first form of the model, took 4.3 minutes for step 17 alone. Every property except ``CmdRefused_A`` did not finish step 17 in 3.5 minutes. The responses alone, with the final model, took 2.2 minutes for step 18 and did not finish step 19 in 4 minutes. Yices and ABC's ``bmc3`` were slower than bitwuzla on the same task.
* Attempts with restricted input, on an earlier form of the harness that had switches for them. At most two requests in the run did not finish step 18 in 4 minutes. A fixed action of two adds, with the responses alone, took 2.5 minutes for step 19 and did not finish step 20 in 3 minutes. Indices of 4 bits with the opcodes SET, ADD and SUB and register transfers only during the clear did not finish step 17 in 1.8 minutes. The cost lies in the ways in which the words, fields and widths of several ops can meet rather than in the ALU arithmetic, so these switches were dropped. The deep tasks above keep the request bounds for a longer run, and none of them was run to its end here.
* ``AluInputs_A``, ``RegisterState_A`` and the tile compare ``ArrayWord_A`` are not in ``make ci``. In an earlier run of the same harness, ``AluInputs_A``, ``RegisterState_A`` and ``ArrayWord_A`` passed at depth 17 in 130 s, a window in which the tile holds only the clear. ``CmdRefused_A`` is proved to depth 15 only, so it sees commands and ``APPLY`` writes up to step 14.
* The ALU functions. The model shares ``tcms_salu_alu`` and ``tcms_salu_result`` with the stage, so a fault in them is not found here. The datapath testbench checks them against the independent reference model.
* The large and small builds, whose programs, words and index widths differ. Their responses, read data, busy flags and refusals are checked by the simulation copy in every stage test.
* Counters, interrupts, ``req_ready_o`` and bubbles are not compared with the model here. The props tasks (``formal/salu/tcms_salu_props.sby``) cover progress, the RAM ports and ready.
* Reset is asserted in step 0 only, and ``test_en_i`` is 0.

Planted bugs
============

Each bug was applied by hand to a copy of the RTL or the model in the build folder, never to the repository, and the copy was run with the settings of the named task or test.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Bug
     - Run
     - Result
   * - ``tcms_salu_decode``: a 16-bit entry's offset gets bit 3 set, so its field mask is empty
     - ``order``, depth 19
     - ``ReadData_A`` fails in step 18
   * - ``tcms_salu_execute``: X takes the old lo from the candidate even when the request in W is on the same field
     - ``order``, depth 19
     - ``ResponsePred_A`` fails in step 18
   * - same bug, in the simulator
     - ``salu_dependences`` on the small build, seed 44
     - ``OrderResponse_A`` fails, as does the testbench's own response check
   * - model copy: the expected result flips bit 0 when bits 3 to 0 of operand A are 5
     - ``salu_random_full`` on the small build, seed 23, with the copy bound
     - ``OrderResponse_A`` fails

Properties in simulation
========================

The file list ``formal/salu/tcms_salu_order_sim.f`` binds ``tcms_salu_order_sva`` (``formal/salu/tcms_salu_order_sva.sv``) into every ``tcms_salu_top``. It instantiates the same model and holds ``ResponseValid_A`` to ``CmdRefused_A`` as concurrent assertions (named ``Order...``). The stage's top-level testbench list ``dv/salu/top/tb_tcms_salu_top.f`` includes it, so every stage test checks them on the large and small builds. The model is sized by the build's package, 16,384 words on the large build, and the simulation copy compares responses, CPU read data, ``STATUS.BUSY`` and command refusals but not the array, whose words it does not export. The netlist testbench leaves the bind out. The copy raised the CPU time of ``salu_random_long_large`` from 3.6 s to 4.2 s, in one simulator run of each.

Progress, RAM port and ready properties
=======================================

A second checker, ``tcms_salu_props`` (``formal/salu/tcms_salu_props.sv``), times every CPU command and every ``APPLY`` from the ports as the stateful stage interface gives it (sections "Acceptance and latency", "Timing and bubbles" and "Program changes"). It checks against that timing when CPU operations complete, when ``req_ready_o`` is low, and that the RAM wrapper never reads a word that it writes at the same edge. ``formal/salu/tcms_salu_props_bind.sv`` binds it into every ``tcms_salu_top``. The module holds each property twice: under ``FORMAL`` as a clocked assertion of one expression for the proofs, and otherwise as a concurrent assertion through ``tcms_assert.svh`` for the simulator. Both copies have the same names.

The timing model
----------------

The checker sees an APB transfer in its access cycle (``psel_i``, ``penable_i`` and ``pready_o`` high). A ``CMD`` write of READ, WRITE, READ_CLEAR or FILL without ``pslverr_o`` starts a command, and a ``CMD`` write of ``APPLY`` without ``pslverr_o`` is an accepted ``APPLY``. The checker keeps its own copies of ``CPU_WAIT``, ``FILL_COUNT`` and ``STAGE_REGION``, written by the APB writes it sees, and its own copy of each program's region, written at every accepted ``APPLY``. From these it derives:

* the pending word of a command, from the cycle after the access cycle, and of every later fill word from the cycle in which the word before it enters;
* the entry of a word in the cycle after the first cycle without an acceptance, counting from the cycle in which it became pending;
* a bubble in the cycle in which a word has been pending for ``CPU_WAIT`` cycles, each with an acceptance, where ``CPU_WAIT`` is the value taken at the command;
* the completion of a command five cycles after its last word entered;
* the three cycles after the access cycle of an ``APPLY`` that moves a region, which it decides from its copies of the staging and program regions.

Five values cannot be seen at the ports in every cycle, so the checker takes them from named signals of ``tcms_salu_top``:

.. list-table:: Internal signals the checker reads
   :header-rows: 1

   * - Value
     - Signal
   * - ``STATUS.READY``
     - ``array_ready``
   * - ``STATUS.BUSY``
     - ``busy``
   * - ``INT_STATUS`` as it reads, for ``CPU_DONE``
     - ``u_regs.int_visible``
   * - ``CPU_RDATA_HI`` and ``CPU_RDATA_LO``
     - ``cpu_rdata``
   * - The ``BUBBLES`` event
     - ``bubble``
   * - A CPU op entering the pipeline (stage D)
     - ``cpu_op.valid``
   * - RAM wrapper ports
     - ``re_i``, ``raddr_i``, ``we_i``, ``waddr_i``, ``clr_i`` and ``clr_addr_i`` of ``u_array.u_ram``

Properties
----------

.. list-table:: Properties of the checker
   :header-rows: 1

   * - Property
     - Task
     - Statement
   * - ``WordEntersInTime_A``
     - control
     - Every word of a command, and so every word of a fill, enters the pipeline no later than ``CPU_WAIT + 1`` cycles after it became pending.
   * - ``CommandInTime_A``
     - control
     - ``STATUS.BUSY`` reads 0 no later than ``CPU_WAIT + L + 4`` cycles after the access cycle of a READ, WRITE or READ_CLEAR.
   * - ``DoneAfterLastWord_A``
     - control
     - When the last word of a command enters in cycle ``e``, ``STATUS.BUSY`` reads 1 up to cycle ``e + 4`` and 0 in cycle ``e + 5``, and ``INT_STATUS.CPU_DONE`` reads 1 in cycle ``e + 5``.
   * - ``EntryAsSpecified_A``
     - control
     - A CPU op enters the pipeline in exactly the cycles that the timing model gives.
   * - ``BusyMatches_A``
     - control
     - ``STATUS.BUSY`` equals the timing model's busy flag in every cycle, from the cycle after the access cycle until the completion.
   * - ``DoneSet_A``
     - control
     - ``INT_STATUS.CPU_DONE`` reads 1 in the completion cycle.
   * - ``CommandWhenIdle_A``
     - control
     - No command is accepted while the timing model is busy.
   * - ``ReadyLowInReset_A``
     - control
     - ``req_ready_o`` is low while ``rst_ni`` is low.
   * - ``ReadyLowOnlyAsSpecified_A``
     - control
     - Out of reset, ``req_ready_o`` is low only while ``STATUS.READY`` is 0, in a bubble of the timing model, or in the three cycles after the access cycle of an ``APPLY`` that moves a region.
   * - ``ReadyLowInBubble_A``
     - control
     - ``req_ready_o`` is low in every bubble of the timing model.
   * - ``ReadyLowAfterMove_A``
     - control
     - ``req_ready_o`` is low in the three cycles after the access cycle of an ``APPLY`` that moves a region.
   * - ``BubbleCounted_A``
     - control
     - The ``BUBBLES`` event occurs in exactly the bubbles of the timing model.
   * - ``RamReadNotWritten_A``
     - ram
     - The RAM wrapper never reads a word that it writes at the same edge.
   * - ``RamReadNotCleared_A``
     - ram
     - The RAM wrapper never reads a word whose tile word the clear writes at the same edge.

A fill of ``N`` words thus completes within ``N * (CPU_WAIT + 1) + 6`` cycles of its access cycle, by ``WordEntersInTime_A`` for each word and ``DoneAfterLastWord_A`` for the last. A one-word command completes within ``CPU_WAIT + 7`` cycles by the same two properties, which is inside the bound of ``CommandInTime_A``.

Three properties run in the simulator only:

* ``ReadDataAtDone_A``: ``CPU_RDATA`` changes only in the completion cycle of a READ or READ_CLEAR.
* ``StatusRead_A``: an APB read of ``STATUS`` returns the timing model's busy flag and ``STATUS.READY``.
* ``CommandDone_A``: for ``CPU_WAIT`` of 0 to 3, ``STATUS.BUSY`` reads 0 within ``##[1:CPU_WAIT + L + 4]`` of the access cycle, written as a sequence.

The first two depend on data values, ``CPU_RDATA`` itself or the register read mux that includes it, and would bring the whole datapath into the cone of ``control``. The value of ``CPU_RDATA`` is proved by ``ReadData_A`` in the ``order`` task.

Assumptions
-----------

The checker adds these assumptions in the proofs. The harness's sequencer already meets the first two.

.. list-table:: Assumptions of the checker
   :header-rows: 1

   * - Assumption
     - Rule
   * - ``ApbAccessAfterSetup_M``
     - Every access phase follows the setup phase, or an access phase with ``pready_o`` low, of the same transfer, with the same address, direction and data.
   * - ``ApbAccessFollows_M``
     - A setup phase, or an access phase with ``pready_o`` low, is followed by an access phase.
   * - ``CpuWaitSmall_M``
     - ``CPU_WAIT`` is written only with values 0 to 3.
   * - ``CommandWaitSmall_M``
     - A CPU command is accepted only while ``CPU_WAIT`` holds 0 to 3, so that no command runs with the reset value 16.

Running the proofs
------------------

``make formal`` runs the three tasks of ``formal/salu/tcms_salu_props.sby`` that are tagged ``ci``. Each task selects its properties by a define (``TCMS_SALU_PROPS_PROGRESS``, ``TCMS_SALU_PROPS_READY``, ``TCMS_SALU_PROPS_RAM`` or ``TCMS_SALU_PROPS_COVER``) and runs the harness with ``CheckOrder=0`` and ``AssumeAluFit=0``. Without the second, the harness's assumption on the ALU results brings the whole datapath into the cone of every property, and ``control`` did not finish in 300 s. The script deletes the harness's own covers. It fails a task whose count of assertions or covers differs from the table below, or that finds any assumption besides the four of the checker, so that a later assumption of the harness cannot narrow these proofs unseen. You can run one task with, for example, ``make formal FORMAL_TASKS= SALU_FORMAL_TASKS= SALU_PROPS_TASKS=ram``.

.. list-table:: Tasks of ``formal/salu/tcms_salu_props.sby`` (in ``make ci``)
   :header-rows: 1

   * - Task
     - Properties
     - Engine
     - Depth
     - Wall (s)
     - CPU (s)
     - Result
   * - ``control``
     - the 12 progress and ready properties
     - abc pdr
     - unbounded
     - 129
     - 152
     - pass
   * - ``ram``
     - ``RamReadNotWritten_A``, ``RamReadNotCleared_A``
     - abc pdr
     - unbounded
     - 11
     - 18
     - pass
   * - ``cover``
     - 5 cover points
     - smtbmc yices
     - 24
     - 28
     - 34
     - pass, all 5 reached by step 19

Times are those of one run of these three tasks alone, ``make formal FORMAL_TASKS= SALU_FORMAL_TASKS= FORMAL_JOBS=2``, on the shared eight-core machine with a load average of about 5. The run took 130 s of wall time and 204 s of CPU time. An earlier run of the same tasks took 74 s and 145 s, most of the difference being ``control``. CPU time is the process time that SymbiYosys reports for the task, front end included.

.. list-table:: Cover points of the ``cover`` task
   :header-rows: 1

   * - Cover point
     - Reached when
     - First step
   * - ``ReadyAfterClear_C``
     - ``req_ready_o`` rises for the first time after reset
     - 11
   * - ``ApplyWindowUnderLoad_C``
     - a request is offered after the clear in the window of an ``APPLY`` that moves a region
     - 11
   * - ``BubbleUnderLoad_C``
     - a request is offered in a bubble
     - 12
   * - ``CommandUnderLoad_C``
     - a command completes after a bubble with a request offered in every cycle from its access cycle
     - 18
   * - ``FillDone_C``
     - a fill of two or more words completes
     - 19

Planted bugs
------------

Each bug was applied by hand to a copy of the RTL in the build folder, never to the repository. The proof runs used the ``control`` or ``ram`` task. Most ran before ``AssumeAluFit=0`` was set, and the first row and the region window were repeated with the final settings, with the results shown. The simulator runs used one test of the small build with the bound checker.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Bug
     - Proof
     - Simulator test and checker assertions that failed
   * - ``tcms_salu_hazard``: the read skip leaves out the source at distance 3
     - ``RamReadNotWritten_A`` fails in step 33
     - ``salu_dependences``: ``RamReadNotWritten_A``
   * - ``tcms_salu_regs``: CPU commands accepted during the clear
     - ``RamReadNotCleared_A`` fails in step 8
     - ``salu_clear_commands``: none of the checker, because no read met the cleared tile word. With the clear address also moved to the read address, ``RamReadNotCleared_A`` fails.
   * - ``tcms_salu_access``: the wait ends one acceptance late
     - ``ReadyLowInBubble_A`` and ``BubbleCounted_A`` fail in step 13
     - ``salu_bubbles``: ``ReadyLowInBubble_A``, ``ReadyLowOnlyAsSpecified_A``, ``BubbleCounted_A``, ``WordEntersInTime_A``
   * - ``tcms_salu_access``: the wait never ends, so a word waits for a free cycle
     - ``WordEntersInTime_A`` fails
     - ``salu_target_cpu_wait``: ``CommandInTime_A``, ``CommandDone_A``, ``WordEntersInTime_A``, ``ReadyLowInBubble_A``, ``BubbleCounted_A``
   * - ``tcms_salu_access``: a word may not enter in a bubble cycle
     - ``EntryAsSpecified_A``, ``WordEntersInTime_A``, ``ReadyLowInBubble_A`` and ``BubbleCounted_A`` fail in step 13
     - ``salu_bubbles``: ``EntryAsSpecified_A``, ``EntryOnlyAsSpecified_A``, ``BusyMatches_A``, ``CommandInTime_A`` and others
   * - ``tcms_salu_access``: busy falls one cycle late
     - ``BusyMatches_A`` and ``DoneAfterLastWord_A`` fail in step 19
     - ``salu_smoke``: ``BusyMatches_A``, ``DoneAfterLastWord_A``
   * - ``tcms_salu_access``: busy never falls, proved with ``CommandInTime_A`` alone
     - ``CommandInTime_A`` fails in step 22
     - not run
   * - ``tcms_salu_access``: no completion event
     - ``DoneSet_A`` and ``DoneAfterLastWord_A`` fail in step 18
     - ``salu_smoke``: ``DoneAfterLastWord_A``
   * - ``tcms_salu_regs``: a CPU command is accepted while busy
     - ``CommandWhenIdle_A`` fails in step 13
     - ``salu_rtl_review_last_busy``: ``CommandWhenIdle_A``, ``DoneAfterLastWord_A``, ``CommandDone_A``
   * - ``tcms_salu_decode``: the region window lasts two cycles
     - ``ReadyLowAfterMove_A`` fails in step 11
     - ``salu_apply_traffic``: ``ReadyLowAfterMove_A``
   * - ``tcms_salu_top``: ready is also low after every accepted ``APPLY``
     - ``ReadyLowOnlyAsSpecified_A`` fails in step 11
     - ``salu_apply_traffic``: ``ReadyLowOnlyAsSpecified_A``
   * - ``tcms_salu_top``: ready resets to 1
     - ``ReadyLowInReset_A`` fails in step 1
     - ``salu_reset_traffic``: ``ReadyLowInReset_A``
   * - ``tcms_salu_access``: ``CPU_RDATA`` also loads at a WRITE
     - not in the proofs
     - ``salu_rtl_review_cpu_edges``: ``ReadDataAtDone_A``, while the test itself passed
   * - ``tcms_salu_regs``: ``STATUS.BUSY`` reads 0
     - not in the proofs
     - ``salu_rtl_review_last_busy``: ``StatusRead_A``

What these proofs leave out
---------------------------

* ``CPU_WAIT`` above 3, its reset value 16 included, is not proved. Without ``CommandWaitSmall_M`` the ``control`` task did not finish in 600 s with the final settings. Earlier attempts, with the harness's ALU assumption still in, did not finish in 300 s either. The simulator checks every value that the tests use, 0, 1, 16 and 255 among them (``salu_target_cpu_wait``).
* The formal build keeps its 8 words in flops, so the tiled branch of ``tcms_ram_1r1w`` is checked in the simulator only, by the same two RAM properties and the wrapper's own assertions.
* Reset is asserted in step 0 only. Resets under traffic are checked in the simulator (``salu_reset_traffic`` and ``salu_rtl_review_reset_states``).
* ``STATUS.READY``, ``STATUS.BUSY``, ``INT_STATUS.CPU_DONE``, the ``BUBBLES`` event and the entry of a CPU op are taken from the internal signals above rather than through APB reads.

Properties in simulation
------------------------

The file list ``formal/salu/tcms_salu_props_sim.f`` holds the checker and its bind, and ``dv/salu/top/tb_tcms_salu_top.f`` includes it. Every test of ``dv/salu/tests.list`` that runs ``tb_tcms_salu_top`` therefore checks the concurrent copies on the large and small builds, in the simulator and, for the tests marked for it, in Verilator. The simulation copy has no assumptions, so the tests may use every value of ``CPU_WAIT``, and it keeps the five cover points. It splits ``EntryAsSpecified_A`` into ``EntryAsSpecified_A`` (every entry of the timing model happens) and ``EntryOnlyAsSpecified_A`` (no other entry happens). One run of ``make test TEST_LIST=dv/salu/tests.list JOBS=3`` passed all 85 runs of the list with the checker bound (112 s of wall time, 393 s of CPU time). On ``salu_target_throughput_zipf`` the checker added about 3% to the simulator's CPU time.

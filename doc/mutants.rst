==============
Mutant testing
==============

The mutants are deliberate test bugs. Each one is a single changed line of a unit's RTL, and it exists only to show that the unit's test notices the change. A mutant is applied to a copy of ``rtl/`` and ``dv/`` in the build folder and never to the design itself, and no switch in the product turns one on.

The sketch's mutants are kept in one table, ``dv/mutants/mutants.tsv``, and the stateful stage's in a table of their own (see the last section). Each row gives the unit, the file and line, the class (control or data), the operator, the old and the new text of the line, the test that should catch the fault, and the outcome of the last recorded run. The note column holds a waiver or an equivalence proof where a mutant survives.

Running the mutants
===================

``make mutants`` runs ``dv/mutants/run_mutants.py``. For every test that the selected rows name, the runner first runs that test on an unchanged copy. A unit takes part only if all of its tests pass there, which is the selection that CI uses. You can also pick rows yourself:

.. code-block:: sh

   python3 dv/mutants/run_mutants.py --units drain,reporter
   python3 dv/mutants/run_mutants.py --ids m05,m09 --record

The runner needs the simulator templates in the environment, as ``dv/run_tests.py`` does, so run it through make. For each row it copies the sources, finds the old text at its line or exactly once within 50 lines of it, and writes the new text there. It then elaborates the test's testbench with slang and runs the test through ``dv/run_tests.py`` with a list that holds only that test's line. The ``sim=verilator`` option is dropped, so each mutant runs once, in the simulator. The mutants run in parallel, one job per core by default.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
     - Counted as
   * - killed
     - The test failed with ``TEST FAILED`` or a failed assertion, including the testbench's cycle watchdog
     - passed
   * - survived
     - The test passed
     - failed
   * - waived
     - The test passed, and the note gives the reason for a waiver
     - neither
   * - equivalent
     - The test passed, and the proof that the note names passed too
     - neither
   * - no build
     - The copy does not elaborate
     - failed, and the row leaves the table
   * - line gone
     - The old text is no longer at or near its line
     - failed, and the row leaves the table
   * - timeout
     - The test reached its wall-clock limit
     - failed
   * - error
     - The test failed without a verdict of the testbench, for example in the simulator's compiler
     - failed
   * - not run
     - The named test is missing from ``dv/tests.list`` or fails on the unchanged design
     - failed

A build error or a wall-clock time-out is never a kill. At most two rows may be waived, and the runner refuses a table with more. The runner prints one line per mutant and closes with ``N passed, N failed``. It exits nonzero if any selected row failed. With ``--record`` it writes the outcomes, and any line number that moved, back into the table.

How the lines were drawn
========================

``dv/mutants/draw_mutants.py`` reads the unit files listed below and collects their lines of logic. These are the lines of continuous assignments, of statements in ``always`` blocks and functions, of ``if`` and ``case`` conditions and of case items. Comments, declarations, port lists, instances and their connections, assertions, code under ``ifdef``, lines of ``begin`` or ``end`` alone, loop headers, generate constructs and the reset condition of a flop block are left out. So is every statement whose signal is read only by assertions or by nothing, such as a lint sink. This rule goes by name, so a checker-only signal that shares its name with a design signal can still be drawn.

A line is control when it holds a condition (``if``, ``else if``, a case selector, a case label) or when the signal it assigns is control. A signal is control when its name contains one of the words ``valid``, ``ready``, ``req``, ``request``, ``take``, ``fire``, ``go``, ``done``, ``busy``, ``state``, ``count``, ``ptr``, ``full``, ``empty``, ``start``, ``last``, ``stall``, ``credit``, ``pending``, ``held``, ``load``, ``enable``, ``en``, ``marker``, ``seen``, ``push``, ``pop``, ``clear``, ``clr``, ``run``, ``active``, ``hit``, ``kill``, ``found``, ``mapped``, ``access``, ``timer``, ``idle``, ``ending``, ``sel`` or ``select``, when some statement gives it a one-bit constant or an expression with ``&&``, ``||`` or ``!``, or when it is a plain copy of a control signal. Every other line is data.

The script passes the control and the data lines, each class as ``file:line`` keys sorted as text, through ``shuf --random-source=dv/mutants/seed.bin``. The random source is 64 KiB of random bytes and never changes. The script then walks each shuffled class from the top and takes 15 lines. The fault of a line is the first operator in the list below that applies to it, at its first place in the line. The assignment operator itself is never changed. A line that no operator applies to is passed over for the next line of the shuffle, and the script prints it. A changed bit index must still elaborate in the large build, or the next operator is tried.

.. list-table::
   :header-rows: 1

   * - Order
     - Operator
   * - 1 to 6
     - ``==`` to ``!=``, ``!=`` to ``==``, ``<`` to ``>=``, ``<=`` to ``>``, ``>`` to ``<=``, ``>=`` to ``<``
   * - 7 to 9
     - ``&&`` to ``||``, ``||`` to ``&&``, drop a ``!``
   * - 10
     - ``1'b1`` to ``1'b0`` and back
   * - 11 to 14
     - binary ``+`` to ``-``, binary ``&`` to ``|``, binary ``|`` to ``&``, drop a ``~``
   * - 15
     - an integer constant n to n+1 (a sized literal wraps at its width)
   * - 16
     - a constant bit index i to i+1
   * - 17
     - swap the two arms of ``?:``

The lines were drawn once, after every unit existed and the reporter compiled. A row leaves the table only if its mutant does not build or its line is gone. It then moves to ``dv/mutants/removed.tsv``, and ``draw_mutants.py --add`` shuffles the current lines again with the same random source and adds lines of the same class, skipping every line that either table holds, until each class again has 15 rows. Later draws only add rows.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Test that should catch a fault
   * - Intake
     - ``rtl/tcms_intake.sv``
     - ``top_gaps_backpressure``
   * - Hash
     - ``rtl/tcms_hash.sv``
     - ``hash_large``
   * - Scoreboard
     - ``rtl/tcms_scoreboard.sv``, ``rtl/tcms_sb_*.sv`` except the package
     - ``core_random_zipf``
   * - Bank controller
     - ``rtl/tcms_bank_ctrl.sv``, ``rtl/tcms_bank.sv``
     - ``core_random_zipf``
   * - Update engine
     - ``rtl/tcms_update.sv``
     - ``tcms_update_unit``
   * - Epoch manager
     - ``rtl/tcms_epoch.sv``
     - ``top_swap_sources``
   * - Drain
     - ``rtl/tcms_drain.sv``
     - ``drain_large``
   * - Reporter
     - ``rtl/tcms_reporter.sv``, ``rtl/tcms_hh_filter.sv`` once it exists
     - ``reporter_large``
   * - Registers
     - ``rtl/tcms_regs.sv``
     - ``top_apb_regs``

The row of a survivor can name a newer test that catches it, as the rows of m02 and m28 do.

Results
=======

The figures below were measured by ``run_mutants.py --record``, the runner of the ``mutants`` target, on the table as it stands, with the tests of ``dv/tests.list`` at the time. The hash and the epoch manager have no row in this draw. The registers' rows ran once ``top_apb_regs`` passed on the unchanged design.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Not run
   * - Intake
     - 2
     - 2
     - 0
     - 0
   * - Scoreboard
     - 8
     - 8
     - 0
     - 0
   * - Bank controller
     - 6
     - 5
     - 1
     - 0
   * - Update engine
     - 4
     - 4
     - 0
     - 0
   * - Drain
     - 2
     - 2
     - 0
     - 0
   * - Reporter
     - 4
     - 4
     - 0
     - 0
   * - Registers
     - 4
     - 4
     - 0
     - 0

No row is waived. Five rows left the table and were replaced by later draws of the data class. Row m27 turned ``(SlotWidth + 1)'`` into a zero-width cast, and row m32 gave ``open_sum[1]`` a second driver, so neither elaborates. The lines of m19, m23 and m25 were changed by their designers after the draw.

Survivors
---------

m31 (bank controller, ``pair_of`` in ``rtl/tcms_bank.sv``) is equivalent in the large and small builds. The bit that the fault sets lies above the width of ``pair_t`` after the shift, so the cast drops it. ``dv/mutants/proofs/m31.sby`` proves the two expressions equal with the large and the small configuration packages, and the runner repeats that proof whenever the mutant survives. In the formal build, where a word has one bit, the two differ, and ``core_random_uniform_formal`` and ``core_random_mix_formal`` kill the mutant.

m02 and m28 (scoreboard match stage) survived ``core_random_zipf`` and the twelve other large core tests, because the core testbench checks values only and never offers two independent updates per cycle for long. Their rows now name ``top_throughput_uniform``, which kills both.

m04 and m10 (registers) survived ``top_apb_regs`` at first. m04 drives read data outside reads, which the specification then did not forbid. The specification now requires ``prdata_o`` to be 0 outside the access phase of a read, and the top testbench checks it, which kills m04. m10 changes when the first failing drain address is captured, which ``top_apb_regs`` never drives. Its row now names ``top_slverr_reset``, which kills it.

* m02 widens the victim compare of an older slot issuing in the same cycle from ``victim_wb && same_bank && word`` to ``victim_wb || (same_bank && word)``. A younger update then waits a cycle behind every older slot that writes back a victim. Every result stays right, but the throughput test measures 0.91 updates per cycle against its limit of 1.5 (1.77 without the fault).
* m28 inverts the bank compare of the pair in one cycle. Slot 1 then waits whenever any row's banks differ, and two updates whose rows all share banks but whose indices differ issue together. The throughput test fails on the scoreboard's ``OneSlotPerBank_A`` assertion.

Equivalence proofs
------------------

A row whose note begins with ``equivalent:`` needs a proof in ``dv/mutants/proofs/`` named after its id. The runner runs every task of that SymbiYosys file on the unchanged sources, and the row counts as equivalent only if each task passes. You can run one yourself from the repository folder:

.. code-block:: sh

   sby -f -d build/proofs/m31_large dv/mutants/proofs/m31.sby large

Stateful stage
==============

The stateful stage has a table of its own, ``dv/salu/mutants.tsv``, drawn by the same script with ``--block salu`` from the stage's units and a random source of its own, ``dv/salu/mutants_seed.bin`` (64 KiB of random bytes that never change). A drawn line must still elaborate in the stage's large build. Its ids start with ``s``, and ``make mutants`` runs it beside the sketch's table, with the tests of ``dv/salu/tests.list``. The 30 rows were drawn once, after every unit of the stage existed and its tests passed, and committed before the first run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
     - Test that should catch a fault
     - Rows
     - Killed
   * - Decode
     - ``rtl/salu/tcms_salu_decode.sv``
     - ``salu_random_dense_small_1``
     - 7
     - 7
   * - Hazard
     - ``rtl/salu/tcms_salu_hazard.sv``
     - ``salu_target_reads_writes_small``
     - 1
     - 1
   * - Execute
     - ``rtl/salu/tcms_salu_execute.sv``
     - ``salu_random_dense_small_1``
     - 6
     - 6
   * - ALU datapath
     - ``rtl/salu/tcms_salu_alu.sv``, ``rtl/salu/tcms_salu_result.sv``
     - ``salu_alu_small``
     - 8
     - 8
   * - Array
     - ``rtl/salu/tcms_salu_array.sv``
     - ``salu_smoke_small``, ``salu_reset_hold_small`` for reset values
     - 4
     - 4
   * - Access
     - ``rtl/salu/tcms_salu_access.sv``
     - ``salu_bubbles_small``
     - 1
     - 1
   * - Registers
     - ``rtl/salu/tcms_salu_regs.sv``
     - ``salu_registers_small``
     - 7
     - 7
   * - Top
     - ``rtl/salu/tcms_salu_top.sv``
     - ``salu_smoke_small``, ``salu_reset_hold_small`` for reset values
     - 4
     - 4

The first draw put no row in the array or the top, so a later draw added eight rows (s31 to s38), four from each file:

.. code-block:: sh

   python3 dv/mutants/draw_mutants.py --block salu --units salu_array,salu_top --rows 8

With ``--units``, the script shuffles the lines of the named units alone, with the same random source, and shares the rows evenly by unit and by class. A unit whose lines of one class take too few operators gets the rest from its other class, and the script prints that. No data line of either file takes an operator, because each is a plain copy to an output port, so all eight rows are control. A row of this draw names the cheapest top test, ``salu_smoke_small``, or ``salu_reset_hold_small`` where the line is a reset value, because that test checks the ports and enables while reset is held.

The outcomes were recorded by ``run_mutants.py --record`` on the table as it stands: all 38 rows are killed, none survived and none is waived. The build check runs slang with its ``bad-procedural-force`` error turned off, because the counter-wrap test presets single elements of the register unit's counter array with ``force``, which the simulator takes.

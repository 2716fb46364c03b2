========
Coverage
========

Line and branch coverage of the RTL is measured in Verilator, which runs the same testbenches as the simulator. The same runs count the cover points of the test plans, which are SVA ``cover property`` statements bound to the ports of ``tcms_top``, of ``tcms_salu_top`` and of the RAM wrapper (see the two test plans). The sketch and the stateful stage are measured apart, each against its own limits: 90% of its lines and 90% of its branches, every exclusion with a reason, and every cover point of its test plan hit at least once.

Running it
==========

Run ``make coverage``. It takes the tests of ``dv/tests.list`` and ``dv/salu/tests.list`` that this document names, among those whose testbench and build are selected, builds each testbench configuration once with coverage on, runs its tests in parallel in list order, merges the data of the sketch and of the stage apart, and prints for each of them one line per design file and one per cover point. Each run may take three times the wall-clock limit of its test-list line, because a run with coverage is slower than the simulator's run and shares the machine with the other checks of ``make ci``. It fails when a selected test fails or passes that limit, when the total of the sketch or of the stage is below either limit, when a cover point is not hit, or when a waiver no longer matches its line.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Variable
     - Default
     - Meaning
   * - ``COVERAGE_BUILDS``
     - ``large small salu_large salu_small``
     - Builds whose tests are run
   * - ``COVERAGE_TOPS``
     - every testbench in ``dv/``
     - Testbench tops whose tests are run
   * - ``COVERAGE_LISTS``
     - ``dv/tests.list dv/salu/tests.list``
     - Test lists
   * - ``ALL_TESTS``
     - off
     - Also run the tests that coverage leaves out
   * - ``COVERAGE_WAIVERS``
     - ``dv/coverage_waivers.txt``
     - Exclusions of the sketch
   * - ``COVERAGE_SALU_WAIVERS``
     - ``dv/salu/coverage_waivers.txt``
     - Exclusions of the stateful stage
   * - ``COVERAGE_DIR``
     - ``build/coverage``
     - Builds, logs and data
   * - ``ONLY``
     - all
     - Regular expression on test names
   * - ``REPORT_ONLY``
     - off
     - Report on the data of the last run without running tests
   * - ``JOB_SLOTS``
     - none
     - Folder of job slots shared with the other checks, which ``make ci`` sets
   * - ``VERILATOR_LEFT``
     - none
     - Builds whose Verilator test runs ``make test`` left to coverage, which ``make ci`` sets

The results are left in ``COVERAGE_DIR``: one folder per build under ``builds/``, one log and data file per test under ``tests/``, the merged data in ``merged.dat``, sources annotated by ``verilator_coverage`` under ``annotated/``, and every point that was not reached in ``holes.txt``. The stage's merged data, annotated sources and unreached points are in ``salu/`` under ``COVERAGE_DIR``. The tool commands are the ``COV_*`` variables of the tool include.

Which tests run
===============

Coverage runs 28 of the sketch's tests of ``make test``, because a run with coverage on takes about three times the core time of the simulator's run and most tests reach no point that another test has not reached. To choose them, every test of the large and small builds was run once with coverage on (169 tests in 24 builds, all passing, 12,935 s of core time, with the stress test on its first seed of each build). The tests were then picked by core time until they reached every point that the whole list reached, and every cover point of the test plan in two tests where two tests reach it. ``RequestsTogether_C`` is reached by ``top_swap_sources`` alone. The tests marked ``sim=verilator`` are among them, because ``make ci`` leaves their Verilator runs to coverage. ``make test`` still runs every test at full length, and the figures of the specification come from it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Tests
     - Why they run
   * - ``ram_tiles``, ``ram_flops``, ``fifo_depth2``, ``skid``, ``fifo_ram_tiles``, ``fifo_ram_flops``, ``ram_wide_tiles``, ``hash_large``, ``drain_small``, ``reporter_large``, ``regs_large``, ``epoch_sources``, ``top_smoke``
     - Marked ``sim=verilator``, so ``make ci`` runs them in Verilator here
   * - ``top_gaps_backpressure``, ``top_saturation``, ``top_swap_sources``, ``top_slverr_reset``, ``top_apb_regs``, ``top_apb_regs_small``, ``top_idle``, ``top_stress_short_reset``
     - Lanes, saturation, swap sources, drain errors, registers on both builds, idle and resets under traffic
   * - ``top_rep_threshold_limits``, ``top_rep_apply_weight_zero``, ``top_rep_apply_held``, ``top_rep_marker_wait_merge``, ``top_rep_merge_interrupt``, ``top_rules_drain_responses``, ``top_rst_clear_restart``
     - Reporter, epoch configuration, held swaps, interrupt, drain responses and reset in a drain

Every other test is printed with its reason when the run starts and runs in ``make test`` only. The other four seeds of the stress test on each build were not run with coverage, because their first seeds reached no point that the 28 tests miss. ``ALL_TESTS=1`` runs every test of the selected builds and testbenches, and the throughput tests then run 40,000 updates instead of one million. A new test runs under coverage only once it is added to ``COVERAGE_TESTS`` (``SALU_COVERAGE_TESTS`` for the stage) in ``dv/coverage.py``, which is done when it reaches a point that the others do not. The stage's tests are chosen in the same way, as its own section describes.

Under ``make ci``, the tests marked ``sim=verilator`` on the builds of ``COVERAGE_BUILDS`` run in Verilator only here, with coverage on, so that each testbench configuration is built once. ``make test`` prints each of them as left to coverage, and coverage fails if one of them is not among its selected tests.

A test that is listed as a known issue is run as well. Its data is merged only when it passes, and its failure does not fail the target by itself. A cover point that only such a test reaches is then reported as not hit.

How points are counted
======================

Verilator's ``--coverage-line`` places two kinds of points. A line point counts one block of statements: the body of a process, the statements of one ``if`` or ``case`` arm, a function body. A branch point counts one arm of an ``if`` (the ``else`` arm too, also where the source has none) or of a conditional operator. The figures below give both kinds as Verilator places them, so a "line" is a block and may span several source lines.

Points are merged by source position over every instance, build and test of the sketch, or of the stage, and a point counts as reached when any of them reached it. The sketch counts the design files of ``rtl/tcms_large.f`` and ``rtl/tcms_small.f`` outside ``rtl/salu/``, and the stage counts the files of ``rtl/salu/`` in ``rtl/tcms_salu_large.f`` and ``rtl/tcms_salu_small.f``. The wrappers that both use are counted with the sketch, from the sketch's tests alone. The testbenches, the reference model and the register-file macro model are not. A file with processes but no points fails the target, because no selected test elaborated it. Verilator places no points in the functions of a package, so a package (``tcms_salu_pkg.sv`` holds functions) is shown without figures. ``tcms_top.sv`` holds instances and assignments only and has no points.

Cover points are Verilator's user points (``--coverage-user``). A cover point inside the design (``TCMS_COVER``) is printed for information and has no limit.

Exclusions
==========

Each line of ``dv/coverage_waivers.txt`` leaves the points of one source line, or one arm of it, out of both the count and the total. It carries the text that must still be found on that line, so a waiver fails the run once its line has moved instead of excluding another point. A waived point that was reached after all is reported with a note.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Lines
     - Points
     - Reason
   * - ``tcms_hash.sv``, functions ``crc_shift``, ``key_matrix`` and ``seed_matrix``
     - 8 line
     - They run only at elaboration, where they build the constant hash matrices.
   * - ``tcms_sb_match.sv``, function ``far_stage``
     - 3 line
     - Every call passes a loop constant, so the case is resolved at elaboration.
   * - ``tcms_sb_issue.sv``, ``c == 1 ? go[0] : 1'b0``
     - 1 branch (``cond_else``)
     - Every build has at most two slots, so ``c`` is always 1.
   * - ``tcms_ram_1r1w.sv``, address match of the flop variant
     - 1 branch (``else``)
     - Only the wrapper test builds the flop variant, with one word, where the only legal address always matches.
   * - ``tcms_hash.sv`` seed terms and ``tcms_sb_tags.sv`` tag words, load enable
     - 2 branches (``else``)
     - These registers run on a clock gated by their own load enable, so the clock rises only when the load is taken and the hold arm is never reached. The enable is kept so that the function does not depend on the gate.

Results
=======

The sketch's figures below were measured by ``make coverage`` on the RTL, testbenches and test list of version 1.0, with the 28 tests in 14 builds of the section above, all of which passed. The run took 2,584 s of core time and 898 s of wall time on three job slots. The run of every test of the large and small builds, from which the 28 were chosen, reached exactly the same points, and the release run of version 1.0, with 177 tests in 24 builds, gave the same totals (381 of 381 lines and 329 of 330 branches).

The row of ``tcms_bank_ctrl.sv`` and the totals come from a run of ``make coverage COVERAGE_LISTS=dv/tests.list COVERAGE_BUILDS='large small'`` on version 1.2, whose only RTL change is the start of the reset clear in that file. It ran the same 28 tests in 14 builds, all of which passed, in 2,270 s of core time and 836 s of wall time on three job slots, and every other file gave the figures of version 1.0 again.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Design file
     - Lines (blocks)
     - Branches
     - Waived
   * - ``tcms_pipe_reg.sv``
     - 1 of 1
     - 2 of 2
     - 0
   * - ``tcms_sync.sv``
     - 1 of 1
     - 2 of 2
     - 0
   * - ``tcms_skid.sv``
     - 3 of 3
     - 4 of 4
     - 0
   * - ``tcms_fifo.sv``
     - 5 of 5
     - 4 of 4
     - 0
   * - ``tcms_fifo_ram.sv``
     - 7 of 7
     - 18 of 18
     - 0
   * - ``tcms_ram_1r1w.sv``
     - 11 of 11
     - 15 of 15
     - 1
   * - ``tcms_ram_1r1w_wide.sv``
     - 4 of 4
     - 2 of 2
     - 0
   * - ``tcms_intake.sv``
     - 17 of 17
     - 12 of 12
     - 0
   * - ``tcms_hash.sv``
     - 10 of 10
     - 5 of 5
     - 9
   * - ``tcms_sb_tags.sv``
     - 46 of 46
     - 41 of 41
     - 1
   * - ``tcms_sb_match.sv``
     - 26 of 26
     - 12 of 12
     - 3
   * - ``tcms_sb_issue.sv``
     - 36 of 36
     - 45 of 45
     - 1
   * - ``tcms_scoreboard.sv``
     - 23 of 23
     - 14 of 14
     - 0
   * - ``tcms_bank.sv``
     - 5 of 5
     - 8 of 8
     - 0
   * - ``tcms_bank_ctrl.sv``
     - 21 of 21
     - 20 of 20
     - 0
   * - ``tcms_update.sv``
     - 32 of 32
     - 24 of 24
     - 0
   * - ``tcms_core.sv``
     - 2 of 2
     - 0 of 0
     - 0
   * - ``tcms_epoch.sv``
     - 11 of 11
     - 20 of 20
     - 0
   * - ``tcms_drain.sv``
     - 24 of 24
     - 26 of 26
     - 0
   * - ``tcms_reporter.sv``
     - 33 of 33
     - 29 of 30
     - 0
   * - ``tcms_regs.sv``
     - 64 of 64
     - 24 of 24
     - 0
   * - RTL total
     - 382 of 382 (100%)
     - 327 of 328 (99.7%)
     - 15

Both totals meet the 90% limits, all 56 cover points were hit, and the target passed. The one branch that was not reached is the ``if`` arm of ``next_entry`` in ``tcms_reporter.sv``. The filter does wrap, because the caller's test of the last entry is taken on every wrap, but Verilator counts no entry into this arm, which ends in an early ``return``, while it counts the function's last line on every call. The point is left in the figures as Verilator counts it.

Neither figure includes the formal build, which is not a product. Code that only that build elaborates is not measured.

Stateful stage
==============

The stateful stage (``rtl/salu/``) is measured with the same script and limits as the sketch, but its data is merged, annotated and counted on its own. Its cover points are those of its test plan, in ``dv/salu/cover/``, and its exclusions are in ``dv/salu/coverage_waivers.txt``, which has the format of the sketch's waivers.

Builds
------

The stage's testbenches are built at the optimization levels of the Verilator test runs (``COV_SALU_BUILD`` of the tool include), not at the sketch's coverage levels, because its tests are short and the build is most of the cost. The times below were measured on the small build's top-level testbench, on a machine that other jobs shared.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Levels
     - Build, core time
     - ``salu_random_full_small_1``, core time
   * - Sketch's coverage levels (``COV_OPT``)
     - 584 s
     - 0.8 s
   * - Test-run levels (``VSIM_OPT``), chosen
     - 127 s to 179 s
     - 4.5 s to 5.7 s

The large build's top-level testbench took 641 s of core time to build at the sketch's levels and 145 s at the test-run levels.

Which tests run
---------------

To choose the tests, every test of the stage's list at the time (77 tests in 4 builds, before the sign-off and closure tests were added) was run once with coverage on, with ``ALL_TESTS=1``. All of them passed, in 1,525 s of core time. The target tests then run 20,000 requests instead of one million. The tests were picked by core time until they reached every point that the whole list reached, and every point in two tests where two tests of the small build reach it. The small build's tests reach every point that the large build's tests reach, so the large build's top-level testbench is not built. Only the datapath testbench runs on the large build.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Tests
     - Why they run
   * - ``salu_random_full_small_1``, ``salu_alu_large``
     - Marked ``sim=verilator``, so ``make ci`` runs them in Verilator here
   * - ``salu_rtl_review_apply_clear_small``, ``salu_reset_traffic_small_1``, ``salu_rtl_review_reset_states_small``
     - Resets in mid-traffic and APB transfers before the clear ends (``ResetMidTraffic_C``, ``ApbAfterReset_C``)
   * - ``salu_random_test_en_small``, ``salu_closure_whole_fill_small``
     - The hold arm of the configuration registers, which only ``test_en_i`` high reaches
   * - ``salu_rtl_review_cpu_edges_small``, ``salu_closure_whole_fill_small``
     - A fill of the whole array (``FillWholeArray_C``)

The sign-off tests ``salu_reset_hold`` and ``salu_counter_wrap`` of both builds were run with coverage on once as well, and reached no point that the tests above miss.

Exclusions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Lines
     - Points
     - Reason
   * - ``tcms_salu_decode.sv``, ``apply_old``
     - 1 branch (``cond_else``)
     - ``PROG`` has 3 bits and the large and small builds have 8 programs, so every ``APPLY`` names a program of the build. Only the formal build reaches this arm.
   * - ``tcms_salu_regs.sv``, ``default`` of ``prog_field`` and of the staging write
     - 2 line
     - Both callers and the staging write check that the field is mapped, so the field never lies past ``K1``.

Results
-------

The figures below were measured by ``make coverage`` with the 8 tests in 2 builds of the section above, all of which passed. The stage's share was 204 s of core time (builds, runs, merge and annotation), and the whole target, sketch included, took 2,202 s of core time and 721 s of wall time on three job slots. An earlier run of the same tests gave 256 s for the stage, on a machine that more jobs shared.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Design file
     - Lines (blocks)
     - Branches
     - Waived
   * - ``tcms_salu_alu.sv``
     - 5 of 5
     - 2 of 2
     - 0
   * - ``tcms_salu_decode.sv``
     - 35 of 35
     - 19 of 19
     - 1
   * - ``tcms_salu_hazard.sv``
     - 10 of 10
     - 4 of 4
     - 0
   * - ``tcms_salu_array.sv``
     - 7 of 7
     - 2 of 2
     - 0
   * - ``tcms_salu_execute.sv``
     - 23 of 23
     - 38 of 38
     - 0
   * - ``tcms_salu_access.sv``
     - 15 of 15
     - 18 of 18
     - 0
   * - ``tcms_salu_regs.sv``
     - 52 of 61
     - 16 of 16
     - 2
   * - ``tcms_salu_top.sv``
     - 4 of 4
     - 4 of 4
     - 0
   * - Stage total
     - 151 of 160 (94.4%)
     - 103 of 103 (100%)
     - 3

Both totals meet the 90% limits, all 38 cover points were hit, and the target passed. ``tcms_salu_result.sv`` holds assignments only and has no points. The nine line points that were not reached are the arms of ``prog_field`` in ``tcms_salu_regs.sv`` that return a field. ``salu_registers`` reads every staging and program register and the model checks each value, but Verilator counts no entry into a ``case`` arm that ends in ``return``. A ten-line module with such a function showed the same with the installed Verilator: every arm ran and every arm counted 0. The points are left in the figures as Verilator counts them.

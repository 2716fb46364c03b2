Formal proofs
=============

SymbiYosys checks the update core (``tcms_core``) of the formal build against a sequential model. The formal build has two lanes, two rows of eight counters, four banks of two words per row, one cache way per bank, 8-bit counters that saturate at 255 and 3-bit weights. The large and small builds differ from it only in the parameters of their configuration packages (see the Titania-CMS design guide, section "Builds"), and their 32-bit counters and 16-bit weights are not proved. The harness ``formal/tcms_core_formal.sv`` drives every input port of the core from free solver inputs, constrains them to what a legal caller may do, and instantiates the model ``formal/tcms_core_ref.sv`` beside the core. The model applies every pushed update to its own counters of both copies in acceptance order, lane 0 first, and predicts the counters that each update must see, the estimate of each result, the epoch it belongs to and the image that the drain reads. Every register of the core without a reset starts with an arbitrary value, so the proofs also show that nothing relies on initial values.

The formal front end takes only clocked assertions of one expression, so the harness states every property in that form. The file ``formal/tcms_core_props.sv`` holds the same properties as concurrent assertions, and every core test runs them in the simulator (see "Properties in simulation" below).

Running the proofs
------------------

You run the proofs with ``make formal``, which the top-level Makefile provides by including ``formal/formal.mk``. The target runs the tasks of ``formal/tcms_core.sby`` that are listed in ``FORMAL_TASKS``, three at a time (``FORMAL_JOBS``), and writes one work folder per task to ``build/formal/tcms_core_<task>``. It then runs the stateful stage's proofs in the same way, which the stateful stage formal proofs document describes, and the closing count takes every task of both. It prints one line per task and a count, and it fails if any task fails, is undecided, times out or leaves no status. Every task of the core stops at its own timeout (1,800 s), and the whole run at ``FORMAL_LIMIT`` (10,800 s divided by ``FORMAL_JOBS``). You select tasks with ``FORMAL_TASKS`` (for example ``make formal FORMAL_TASKS=order``).

``make ci`` starts ``make formal`` first, beside coverage, mutants, the tests and the other checks. They share ``JOBS`` job slots, and the proofs hold ``FORMAL_JOBS`` of them until they end. Every task counts as one check in the closing ``N passed, N failed`` line, and the log is left in ``build/ci/formal.log``.

``make formal-deep`` runs the deeper tasks of ``FORMAL_DEEP_TASKS``, which take too long for ``make ci``. Each stops at 7,200 s.

A counterexample is written to ``engine_0/trace.vcd`` in the work folder of its task, together with a Yosys witness file that the tools can replay.

After elaboration the script lets every mux take its other input where one input is an x constant. Such constants come only from array selects with out-of-range indices, and the RTL assigns x nowhere. Without this step each of them would become a free input in every step.

Stimulus
--------

Reset is asserted in step 0 only. From step 1 the solver chooses every input in every step, within these rules:

.. list-table:: Rules on the inputs
   :header-rows: 1

   * - Input
     - Rule
   * - ``beat_i``
     - Nothing is pushed in reset. A marker beat carries no update. A beat pushes no more entries than ``iq_free_o`` allows. Index tuples are free (every 3-bit index is a counter), and so are the weights (0 to 7).
   * - ``credit_return_i``
     - At most two per cycle, and never more than the results already seen and not yet returned.
   * - ``drain_rd_i``, ``drain_wr_i``
     - Only out of reset and after the reset clear, and only when every pushed marker has been followed by ``flush_done_o``. Row, group and pair are in range. A read and a write in one cycle never address the same pair word of the same row and group.
   * - ``touch_clr_i``
     - Row and region in range.

"Free input" below means these rules alone. The ``order_pairs`` tasks also bound the number of updates and markers in the whole run (``UpdateLimit`` and ``MarkerLimit``, harness parameters).

The model
---------

The model keeps the counters of both copies, 2 copies x 2 rows x 8 counters of 8 bits. At every push it applies the updates of the beat in lane order (each counter of the tuple becomes ``max(c, sat(min + w))``), and appends to a queue of expected results the estimate and the counters that the update found. A marker appends an entry that holds the number of updates pushed in its epoch, flips the model's active copy and starts a new epoch. Drain writes clear the addressed halves of the model's shadow copy. On the result side the model counts epochs by result markers, counts the results returned in the current epoch, and tracks credits held by the caller, markers still to be flushed and the age of the oldest outstanding entry. A second read pointer follows the updates and markers through stage A of the update engine, in the same order.

The model looks at no signal inside the core except the valid and marker bits of stage A, which it needs to pair each update there with its entry. Only ``ReadMatches_A``, the RAM, queue and credit properties and the covers name other signals of the core, by their hierarchical paths.

Lemma
-----

``ReadMatches_A`` compares the counters that an update sees at stage A, after forwarding, with those the model found for it. The harness also assumes that it held in every step up to two steps before the current one (``ReadMatchedBefore_M``, switched by the harness parameter ``AssumeLemmas``), so that the solver can take older values from it. That assumption cannot hide a failure in a bounded proof, because the first step in which the property fails is still reached with the property holding before it. The planted bugs below include a wrong model value that the assumption must not mask, and it fails in step 8 as expected. An earlier form, registered once instead of twice, did mask it and was dropped. ``ReadMatches_A`` is checked by ``order_pairs`` only, because with free input it made ``order`` slower without moving its depth.

Proofs
------

The depth of a bounded proof is the number of steps checked, step 0 being the reset. The first result can appear in step 10, for an update pushed in step 1, and an update reaches stage A two steps before its result. In the formal build the reset clear covers one tile word. It starts on the first edge after reset, so ``clearing_o`` is high in steps 0 to 3, and the first update can issue in step 6. The clear therefore delays no result.

.. list-table:: Proofs run by ``make formal`` (in ``make ci``)
   :header-rows: 1

   * - Task
     - Stimulus
     - Properties
     - Engine
     - Depth
     - Wall (s)
     - CPU (s)
     - Result
   * - ``order``
     - free
     - results equal the model, credits in range
     - abc bmc3
     - 12
     - 23
     - 70
     - pass
   * - ``order_pairs``
     - at most 2 updates and 1 marker
     - results and the counters seen at stage A equal the model, credits in range
     - abc bmc3
     - 18
     - 257
     - 556
     - pass
   * - ``swap``
     - free
     - nothing lost or doubled across a swap, drain image, drain reads
     - abc bmc3
     - 16
     - 88
     - 144
     - pass
   * - ``progress``
     - free
     - the oldest entry and the flush finish within their limits
     - abc bmc3
     - 34
     - 133
     - 286
     - pass
   * - ``storage``
     - free
     - update reads never meet a write of their pair word, issue queue and window bounds
     - abc pdr
     - unbounded
     - 179
     - 331
     - pass
   * - ``cover``
     - free
     - every cover point is reached
     - smtbmc yices
     - 18
     - 133
     - 248
     - pass, all 13 reached

Times are those of one run of ``make formal SALU_FORMAL_TASKS=`` with the default three jobs, on version 1.2 of the sketch, on the shared eight-core machine with a load average of 3 to 10 from other work. The six tasks took 257 s of wall time. The stateful stage's property tasks ran after them, because the target runs them also when ``SALU_FORMAL_TASKS`` is empty. The wall time of a task runs from the start of the run to the end of the task, so it includes the front end (about half a minute) and any wait for a job slot. CPU time is the process time that SymbiYosys reports for the task and its tools. An earlier run of the same tasks with two jobs and a load average of 19 to 22 took 719 s for the first five, and ``order_pairs`` then used 717 s of its 1,800 s, the largest share of any task.

.. list-table:: Deeper proofs run by ``make formal-deep`` (outside ``make ci``)
   :header-rows: 1

   * - Task
     - Stimulus
     - Depth
     - Wall (s)
     - CPU (s)
     - Result
   * - ``swap_deep``
     - free
     - 17
     - 1,093
     - 826
     - pass
   * - ``order_pairs_deep``
     - at most 2 updates and 1 marker
     - 22
     - 2,127
     - 1,780
     - pass
   * - ``cover_deep``
     - free
     - 40
     - 2,438
     - not reported
     - stopped while checking step 17, with 14 of its 15 points reached and ``Saturated_C`` not

These ran one at a time (``FORMAL_JOBS=1``), with ``cover_deep`` in a run of its own, on the same machine while its load fell from about 20 to about 7. ``order_pairs_deep`` waited 1,093 s for ``swap_deep`` before it started. These deeper runs were made on version 1.1 of the sketch and were not repeated on version 1.2, whose clear ends one step later. There is no deeper task for ``order`` with free input, because its depth 13 did not finish in two attempts (see "What the proofs leave out").

What each window holds
----------------------

The cover task gives the first step in which each case can happen, with free input. An update that waits, forwards or folds in that step reaches stage A two or three steps later, where ``ReadMatches_A`` checks it, and its result two steps after that.

.. list-table:: Cover points of the ``cover`` task
   :header-rows: 1

   * - Cover point
     - Reached when
     - First step
   * - ``Fold_C``
     - an update folds into an earlier one (at issue)
     - 6
   * - ``Bypass_C``
     - an update bypasses the cache (at issue)
     - 7
   * - ``Hit_C``
     - an update hits the cache (at issue)
     - 8
   * - ``FoldChain_C``
     - two folds of one group pass stage A
     - 9
   * - ``MarkerInFlight_C``
     - a marker passes stage A while an older update is between its read and its write
     - 9
   * - ``ForwardH2_C``
     - an update forwards from the second history stage (at issue)
     - 10
   * - ``TwoResults_C``
     - both result slots are valid in one cycle
     - 10
   * - ``PairClash_C``
     - an update waits because its read would meet the write of its pair word four cycles ahead
     - 11
   * - ``NewEpochResult_C``
     - an update of the second epoch returns
     - 11
   * - ``FlushWrite_C``
     - the flush writes a dirty line into the old copy
     - 12
   * - ``VictimForward_C``
     - an update forwards an evicted dirty value (at issue)
     - 14
   * - ``DrainAfterSwap_C``
     - a drain read after the swap returns a nonzero image
     - 15
   * - ``VictimWriteBack_C``
     - a commit writes a victim back to the RAM
     - 16
   * - ``VictimForwardH2_C``
     - an update forwards an evicted dirty value from the second history stage (at issue), ``cover_deep`` only
     - 16
   * - ``Saturated_C``
     - a result estimate reaches 255, ``cover_deep`` only
     - not reached by step 16

The ``cover`` task reached its 13 points in 133 s. These first steps place the named cases in the windows of the tasks as follows.

.. list-table:: Cases inside each window
   :header-rows: 1

   * - Case
     - ``order`` (12, free)
     - ``order_pairs`` (18, 2 updates, 1 marker)
     - ``swap`` (16, free)
     - ``progress`` (34, free)
   * - Fold and fold chain
     - fold chain results in step 11
     - fold only
     - yes
     - yes
   * - Forward from C, H1 or H2
     - no, the first such result is in step 12
     - yes, checked at stage A by ``ReadMatches_A``
     - yes
     - yes
   * - Pair-word wait at distance 4
     - no
     - yes, the waiting update returns by step 17
     - yes (wait in step 11)
     - yes
   * - Marker between an update's read and its write
     - the marker and the older update return, no younger update does
     - yes
     - yes
     - yes
   * - Victim write-back
     - no
     - yes
     - no, first in step 16
     - yes
   * - Victim forward from H2
     - no
     - no
     - no, first at issue in step 16
     - yes
   * - Two markers or more
     - yes, pushed in steps 1 and 2
     - no
     - yes
     - yes
   * - Saturation at 255
     - no
     - no
     - no
     - no

The table says where a case can happen. A task checks it only through its own properties: ``swap`` sees values only in the drained image and the epoch counts, and ``progress`` checks only the time limits of ``ResultProgress_A`` and ``FlushProgress_A``, so its long window says nothing about values.

Properties
----------

.. list-table:: Properties
   :header-rows: 1

   * - Property
     - Task
     - Statement
   * - ``ResultHasPush_A``
     - order
     - Every result slot that carries an update or the marker has a pushed entry in the model, so nothing is returned twice or without a push.
   * - ``ResultKind_A``
     - order
     - A result marker meets a pushed marker and a result update meets a pushed update.
   * - ``EstimateMatches_A``
     - order
     - Every result estimate equals the model's estimate of the same update, in acceptance order.
   * - ``ReadMatches_A``
     - order_pairs
     - Every update at stage A that does not fold sees, after forwarding, the counters that the model found for it.
   * - ``ResultMarkerAlone_A``
     - order
     - A result marker comes with no update in the same cycle.
   * - ``ModelRoom_A``
     - order
     - The model's queue of expected results never overflows, so no check is skipped.
   * - ``CreditBound_A``
     - order
     - The scoreboard's credits cover the slots it issues and never exceed the report FIFO's depth.
   * - ``ResultEpoch_A``
     - swap
     - Every result belongs to the epoch in which its update was pushed.
   * - ``EpochCount_A``
     - swap
     - At every result marker, the number of results returned in the closing epoch equals the number of updates pushed in it, at the counter width.
   * - ``ActiveCopy_A``
     - swap
     - When no marker waits for its flush, ``active_copy_o`` equals the model's active copy.
   * - ``FlushDoneOwed_A``
     - swap
     - ``flush_done_o`` pulses only after a result marker that has not had its pulse yet.
   * - ``DrainMatches_A``
     - swap
     - Every drain read returns the model's shadow copy at the addressed pair word, for all four banks and both halves.
   * - ``DrainReadNotWritten_A``
     - swap
     - No RAM reads a pair word for the drain in the cycle that it is written.
   * - ``UpdateReadNotWritten_A``
     - storage
     - No RAM reads a pair word for an update in the cycle that it is written.
   * - ``QueueNoOverflow_A``
     - storage
     - The issue queue never takes more entries than it has free.
   * - ``QueueCount_A``
     - storage
     - The issue queue's count and free count add up to its depth.
   * - ``WindowBound_A``
     - storage
     - The lookahead window never holds more than its six entries.
   * - ``ResultProgress_A``
     - progress
     - The oldest outstanding entry leaves within 16 cycles, not counting cycles in which the caller holds credits or the reset clear runs. A lone update takes 8 cycles from push to result, and the limit is twice that.
   * - ``FlushProgress_A``
     - progress
     - ``flush_done_o`` follows its result marker within ``CacheWays + 1`` cycles, one per way and one to signal.

What the proofs leave out
-------------------------

* Depth with free input. The aim was at least ten steps of pushes (depth 20 or so) for ``order``, and it reaches 12, which checks the results of updates pushed in steps 1 and 2. Its window holds folds and a fold chain (three updates of one group), but no result that carries a forwarded counter, because the first of those can appear in step 12. Step 12 did not finish in two attempts with free input: 34 minutes with 32-bit counters in an earlier version, and 12 minutes with the formal build's 8-bit counters. A third attempt with ``ReadMatches_A`` did not finish step 11 in 3.5 minutes, so ``order`` runs without it. Bounding the run to six updates and two markers, or to three updates and two markers, left step 12 or 13 unfinished after 4 minutes. Narrower counters alone did not help, and weights of 0 and 1 only did not either, which suggests that the cost lies in the many ways the indices of several updates can meet rather than in the arithmetic.
* Forwarding, the pair-word wait and a marker in flight are therefore shown by ``order_pairs``, whose window holds forwarding from C, H1 and H2, the pair-word wait at distance 4 and a marker between an update's read and its write, but with two updates and one marker only. It has no fold chain, no victim forward and no second swap.
* No task of ``make ci`` holds a victim forward from H2, which first happens at issue in step 16. ``swap_deep`` holds it at issue in its last step, and its properties see values only in drained images. ``VictimForwardH2_C`` and ``Saturated_C`` are in ``cover_deep`` only. A bounded run of three updates and one marker with ``ReadMatches_A``, which would hold fold chains and victim forwards, did not finish step 13 in 5 minutes and was stopped.
* Swaps. ``swap`` has free input, so its window holds several markers, but a drained and cleared copy that becomes active again is not shown by a cover within its 16 steps.
* Values. A counter saturates at 255 after at least 37 updates of weight 7, which no window of ``make ci`` holds. The saturation of the differences in the update engine is exercised only where a counter is at least 128 above the minimum, which also needs more steps.
* The formal build has one cache way, so the LRU order and the choice of the next way are not exercised.
* Reset is asserted in step 0 only, and no property of the harness checks that the core makes no RAM access while ``rst_ni`` is low.
* ``touched_o``, ``idle_o``, ``folds_o`` and the length of the reset clear are not checked.
* ``DrainReadNotWritten_A`` and ``CreditBound_A`` are proved to the depth of their tasks only.
* The large and small builds are not proved. The simulation properties cover them.

Planted bugs
------------

These are deliberate test bugs. Each was applied by hand to a copy of the RTL or the harness in the build folder, never to the repository, and the copy was run with the settings of the named task. They show that the proofs fail when the design is wrong. They were run on version 1.1 of the sketch and were not repeated on version 1.2.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Bug
     - Task settings
     - Result
   * - ``tcms_update``: a row forwarded from C takes the RAM read data instead
     - ``order_pairs``, depth 18
     - ``ReadMatches_A`` fails in step 10 (56 s)
   * - same bug, in the simulator
     - ``core_dependences`` with the bound properties
     - ``ReadMatches_A``, ``EstimateMatches_A`` and ``DrainMatches_A`` fail, as does the testbench's own check
   * - same bug
     - ``order``, depth 12
     - pass, because no result in its window carries a forwarded counter
   * - ``tcms_sb_tags``: the flush writes back no dirty line
     - ``swap``, depth 16
     - ``DrainMatches_A`` fails in step 15 (114 s)
   * - ``tcms_update``: a row forwarded as a victim from H2 takes the line's value instead
     - ``swap``, depth 16
     - pass, because no window of ``make ci`` holds a victim forward from H2
   * - ``tcms_update``: a row forwarded from C takes the RAM read data instead
     - ``swap``, depth 16
     - pass, because no drained image in its window holds a wrong forwarded value
   * - ``tcms_sb_tags``: the flush never signals its end
     - ``progress``, depth 34
     - ``FlushProgress_A`` fails in step 14
   * - harness: ``ReadMatches_A`` compares with the model's value plus one
     - ``order`` settings with ``ReadMatches_A``, depth 14, with ``AssumeLemmas`` and with it off
     - ``ReadMatches_A`` fails in step 8 both ways

Properties in simulation
------------------------

Three checkers hold the same properties as concurrent assertions: ``tcms_core_props`` (``formal/tcms_core_props.sv``), ``tcms_bank_props`` and ``tcms_scoreboard_props`` (one file each in ``formal/``). The file ``formal/tcms_core_props.sv`` also binds them into every ``tcms_core``, ``tcms_bank`` and ``tcms_scoreboard``. The core checker instantiates the same model, ``formal/tcms_core_ref.sv``, and also checks the caller rules that the harness assumes (``CreditReturn_A``, ``DrainAfterFlush_A`` and ``DrainNoSameWord_A``). The weight and update bounds of the harness do not apply in simulation, and the covers stay in the harness.

The core testbench's file list ``dv/core/tb_tcms_core.f`` takes in ``formal/tcms_core_props.f``, so every test that runs ``tb_tcms_core`` checks these properties: the ``core_`` tests of ``dv/tests.list`` in all three builds, in the simulator, and ``core_random_mix_formal`` also in Verilator. To use them with another testbench of the core, add the file list after the design and the testbench:

.. code-block:: text

   -f formal/tcms_core_props.f

A failing assertion reports an error and fails the test in the usual way.

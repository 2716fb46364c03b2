Formal proofs
=============

SymbiYosys checks the update core (``tcms_core``) of the formal build against a sequential model. The formal build has two lanes, two rows of eight counters, four banks of two words per row and one cache way per bank. The harness ``formal/tcms_core_formal.sv`` drives every input port of the core from free solver inputs, constrains them to what a legal caller may do, and instantiates the model ``formal/tcms_core_ref.sv`` beside the core. The model applies every pushed update to its own counters of both copies in acceptance order, lane 0 first, and predicts the estimate of each result, the epoch it belongs to and the image that the drain reads. Every register of the core without a reset starts with an arbitrary value, so the proofs also show that nothing relies on initial values.

The formal front end takes only clocked assertions of one expression, so the harness states every property in that form. The file ``formal/tcms_core_props.sv`` holds the same properties as concurrent assertions for the simulator (see "Properties in simulation" below).

Running the proofs
------------------

You run every proof with ``make formal``, which the top-level Makefile provides by including ``formal/formal.mk``. The target runs the tasks of ``formal/tcms_core.sby`` in parallel, six at a time, and writes one work folder per task to ``build/formal/tcms_core_<task>``. It prints one line per task and fails if any task fails, is undecided, times out or leaves no status. You select tasks with ``FORMAL_TASKS`` (for example ``make formal FORMAL_TASKS=order``) and the number of parallel tasks with ``FORMAL_JOBS``.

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
     - Nothing is pushed in reset. A marker beat carries no update. A beat pushes no more entries than ``iq_free_o`` allows. Index tuples are free (every 3-bit index is a counter). Weights are 0 to 3, because the harness ties the upper 14 weight bits to zero.
   * - ``credit_return_i``
     - At most two per cycle, and never more than the results already seen and not yet returned.
   * - ``drain_rd_i``, ``drain_wr_i``
     - Only out of reset and after the reset clear, and only when every pushed marker has been followed by ``flush_done_o``. Row, group and pair are in range. A read and a write in one cycle never address the same pair word of the same row and group.
   * - ``touch_clr_i``
     - Row and region in range.

Some tasks also bound the number of updates and markers in the whole run (``UpdateLimit`` and ``MarkerLimit``, harness parameters).

The model
---------

The model keeps the counters of both copies, 2 copies x 2 rows x 8 counters of 32 bits. At every push it applies the updates of the beat in lane order (each counter of the tuple becomes ``max(c, sat32(min + w))``), computes the estimate and appends it to a queue of expected results. A marker appends an entry that holds the number of updates pushed in its epoch, flips the model's active copy and starts a new epoch. Drain writes clear the addressed halves of the model's shadow copy. On the result side the model counts epochs by result markers, counts the results returned in the current epoch, and tracks credits held by the caller, markers still to be flushed and the age of the oldest outstanding entry.

The model does not look at any signal inside the core. Only the RAM, queue and credit properties and the covers name signals of the scoreboard and bank controller, by their hierarchical paths.

Proofs
------

The depth of a bounded proof is the number of steps checked, step 0 being the reset. The first result can appear in step 10, for an update pushed in step 1, so a proof of depth ``N`` checks the results of updates pushed up to step ``N - 10``.

.. list-table:: Proofs, as run by ``make formal``
   :header-rows: 1

   * - Task
     - Stimulus
     - Properties
     - Engine
     - Depth
     - Time (s)
     - Result
   * - ``order``
     - any
     - results equal the model, credits in range
     - abc bmc3
     - 13
     - 1045
     - pass
   * - ``order_pairs``
     - at most 2 updates and 1 marker
     - results equal the model, credits in range
     - abc bmc3
     - 18
     - 438
     - pass
   * - ``swap``
     - at most 2 updates and 1 marker
     - nothing lost or doubled across a swap, drain image, drain reads
     - abc bmc3
     - 18
     - 1103
     - pass
   * - ``progress``
     - at most 2 updates and 1 marker
     - the oldest entry and the flush finish within their limits
     - abc bmc3
     - 30
     - 36
     - pass
   * - ``storage``
     - any
     - update reads never meet a write of their pair word, issue queue and window bounds
     - abc pdr
     - unbounded
     - 120
     - pass
   * - ``cover``
     - at most 3 updates and 1 marker
     - every cover point is reached
     - smtbmc yices
     - 18
     - 321
     - pass, all 10 reached

Times are wall-clock times of one ``make formal`` run, which took 1,103 s with all six tasks in parallel on a shared eight-core machine. They vary with the machine's load, and an earlier run on a busier machine took 1,499 s. The CPU time of ``swap`` was 3,080 s, of which step 17 took 814 s, and that of ``order`` 2,022 s, of which step 12 took 1,000 s.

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
   * - ``ResultMarkerAlone_A``
     - order
     - A result marker comes with no update in the same cycle.
   * - ``ModelRoom_A``
     - order
     - The model's queue of expected results never overflows. This checks the harness.
   * - ``CreditBound_A``
     - order
     - The scoreboard never issues more updates than it holds credits for, and never holds more than ``ReportFifoDepth``.
   * - ``ResultEpoch_A``
     - swap
     - Every result belongs to the epoch that it was pushed in.
   * - ``EpochCount_A``
     - swap
     - At every result marker, the number of results returned in the closing epoch equals the number of updates pushed in it.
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

.. list-table:: Cover points of the ``cover`` task
   :header-rows: 1

   * - Cover point
     - Reached when
     - First step
   * - ``Fold_C``
     - an update folds into an earlier one
     - 6
   * - ``Bypass_C``
     - an update bypasses the cache
     - 7
   * - ``Hit_C``
     - an update hits the cache
     - 8
   * - ``ForwardH2_C``
     - an update forwards from the second history stage
     - 10
   * - ``TwoResults_C``
     - both result slots are valid in one cycle
     - 10
   * - ``NewEpochResult_C``
     - an update of the second epoch returns
     - 11
   * - ``FlushWrite_C``
     - the flush writes a dirty line into the old copy
     - 12
   * - ``VictimForward_C``
     - an update forwards an evicted dirty value
     - 14
   * - ``DrainAfterSwap_C``
     - a drain read after the swap returns a nonzero image
     - 15
   * - ``VictimWriteBack_C``
     - a commit writes a victim back to the RAM
     - 16

What the proofs leave out
-------------------------

* Depth. The aim was 20 to 30 steps, and only ``progress`` reaches it. ``order_pairs`` and ``swap`` stop at 18 and ``order`` at 13, because the solver time grows steeply with depth. With any stimulus, step 12 is the first in which a result can carry a forwarded counter, and it alone took 1,000 s. The ``order`` proof therefore checks the results of updates pushed in steps 1 to 3 only (up to six updates and markers), with forwarding from C but not from the history stages. A separate run of ``order`` to depth 16 finished step 12 and was stopped after 34 minutes on step 13, which is therefore undecided.
* Update count. ``order_pairs``, ``swap`` and ``progress`` allow two updates and one marker in the run. They allow every distance that matters between the two updates (folds, forwarding from C, H1 and H2, the delayed read at distance 4, a victim write-back), but no fold group of three or more, no chain of forwards and no victim forward. With two updates, a wrong forwarded value that does not become the minimum changes no estimate, so ``order_pairs`` alone does not catch it (see "Planted bugs").
* Swaps. With one marker the drained copy never becomes active again, so clearing by the drain and a second swap are not proved.
* Values. Weights of 0 to 3 keep every counter far below 2^32-1 and every difference below 2^20, so neither saturation is exercised.
* The formal build has one cache way, so the LRU order and the choice of the next way are not exercised.
* Reset is asserted in step 0 only.
* ``touched_o``, ``idle_o``, ``folds_o`` and the length of the reset clear are not checked.
* ``DrainReadNotWritten_A`` and ``CreditBound_A`` are proved to the depth of their tasks only. In a 40-minute trial run, ``abc pdr`` proved the ``storage`` properties but not these two.
* The large and small builds are not proved. The simulation properties cover them.

Planted bugs
------------

These are deliberate test bugs. Each was applied by hand to a copy of the RTL, outside the repository, and the copy was run with the settings of the named task. They show that the proofs fail when the design is wrong.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - Bug
     - Task settings
     - Result
   * - ``tcms_update``: a row forwarded from C takes the RAM read data instead
     - ``order``, depth 13
     - ``EstimateMatches_A`` fails in step 12
   * - same bug
     - ``swap``, depth 18
     - ``DrainMatches_A`` fails in step 17
   * - same bug
     - ``order_pairs``, depth 14
     - pass (no estimate changes with two updates)
   * - ``tcms_sb_tags``: the flush writes back no dirty line
     - ``swap``, depth 18
     - ``DrainMatches_A`` fails in step 15

Properties in simulation
------------------------

Three checkers hold the same properties as concurrent assertions: ``tcms_core_props`` (``formal/tcms_core_props.sv``), ``tcms_bank_props`` and ``tcms_scoreboard_props`` (one file each in ``formal/``). The file ``formal/tcms_core_props.sv`` also binds them into every ``tcms_core``, ``tcms_bank`` and ``tcms_scoreboard``. The core checker instantiates the same model, ``formal/tcms_core_ref.sv``, and also checks the caller rules that the harness assumes (``CreditReturn_A``, ``DrainAfterFlush_A`` and ``DrainNoSameWord_A``). The weight and update bounds of the harness do not apply in simulation.

To run them with a testbench of the core, add the file list ``formal/tcms_core_props.f`` after the design and the testbench:

.. code-block:: text

   -f formal/tcms_core_props.f

The checkers work in every build. A failing assertion reports an error and fails the test in the usual way.

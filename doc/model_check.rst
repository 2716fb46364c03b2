Model checking
==============

Two Murphi models check the hazard, fold, cache and swap rules before the scoreboard and bank controller RTL settles. They run with rumur outside CI. You run them with ``make -C model``, which generates C with rumur, compiles it with ``cc -O2 -mcx16 -pthread``, runs every model and fails if a model finds an error or runs past 300 seconds.

Update pipeline
---------------

``model/pipeline.m`` is the update pipeline, cycle by cycle, at the formal build's size: two lanes, two rows of 8 counters, and the cache in front of every bank. Each configuration file sets the sizes and the index tuples that the lanes may carry, and is placed in front of the common body.

The model holds the issue queue, a lookahead head of two entries, the P stage (tag lookup), I (issue decision), R1, R2, A, B and C, and two cycles of commit history. Every stage register carries the update's index tuple, copy bit, fold target, group weight ``W`` and prefix, cache path per row (hit, allocate or bypass), way and dirty victim. The model implements the issue rules (bank conflict, fold, partial dependence), forward selection, tags with valid, copy and LRU state, busy ways with the bypass, the victim write-back, the marker and the flush. The macro returns a distinct undefined value for a read of a word that is written on the same edge.

Every cycle the lanes may offer nothing, one update, two updates or the marker. Counters saturate at 3 and weights are 1 or 2. The model checks these properties:

* every committed counter equals the sequential model after the last update of its fold group;
* every estimate equals the sequential estimate, and updates complete in acceptance order;
* no undefined macro data reaches a counter, and every macro bank sees at most one read and one write per edge;
* a hit finds its counter in the way, and a miss finds it in no way;
* the oldest update never waits more than two cycles, so the pipeline always drains when the input stops;
* the image seen through the cache equals the sequential model whenever the pipeline is empty, and the drained image of the old copy equals the sequential model of its epoch.

.. list-table:: Pipeline configurations
   :header-rows: 1

   * - Configuration
     - Banks x words
     - Ways
     - Updates
     - Markers
     - Index tuples
   * - ``pipeline_1way``
     - 4 x 2
     - 1
     - 4
     - 0
     - (0,0), (0,4), (4,4), (1,1)
   * - ``pipeline_swap``
     - 4 x 2
     - 1
     - 3
     - 1
     - (0,0), (0,4), (4,4), (1,1)
   * - ``pipeline_2way``
     - 2 x 4
     - 2
     - 4
     - 0
     - (0,0), (2,2), (4,4)

The tuples are chosen so that the inputs reach a full match, a partial match in either row, a bank conflict with eviction and an independent pair. With one way, indices 0 and 4 share bank 0 and evict each other. The two-way configuration uses two banks of four words, because with two words per bank two ways hold every word and the LRU way never matters.

Epoch handshake
---------------

``model/epoch.m`` models the swap as messages between the epoch manager, the intake, the pipeline, the bank controller, the drain and the memory. A message that arrives in a state that does not expect it is an error, and so is a message sent while the previous one is still unread. The swap sources (timer, register command, external tick) may fire in any combination. A request while a swap, flush, drain or reset clear runs is held, counted and flagged, and merges with further requests. Updates are counted in the cache or the macro of the copy they issued to. The drain sends three bursts with at most two outstanding, and the memory answers each with OKAY or SLVERR. Reset may be asserted at any point.

The model checks these properties:

* the drain reads exactly the updates accepted in its epoch, and the shadow copy is all zero before it becomes active again;
* the captured error address is that of the first failing burst;
* no port accepts during reset or the clear;
* a swap request is never lost, a held swap never waits while the manager is idle, and from every state a swap follows every request (a rumur liveness property);
* no state is stuck.

Results
-------

.. list-table:: Results of ``make -C model``
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time (s)
     - Result
   * - ``pipeline_1way``
     - 1,892,382
     - 2,801,663
     - 158
     - pass
   * - ``pipeline_swap``
     - 763,044
     - 1,139,749
     - 18
     - pass
   * - ``pipeline_2way``
     - 539,788
     - 807,003
     - 9
     - pass
   * - ``epoch``
     - 474,432
     - 1,905,870
     - 3
     - pass

The figures are from one ``make model`` run, which runs the models one after another. Compiling the generated C takes about two minutes per pipeline model and is not counted.

Counterexamples
---------------

The models pass with every rule of the plan in place. Each rule was then removed in a copy of the model to confirm that the model catches its absence. Each counterexample is a test case in ``dv/tests/cases`` (``murphi_*.txt``). The core testbench injects the index tuples at the scoreboard input and checks the reference model's counters and estimates. The case files were converted from the traces by ``model/trace_to_case.py``.

.. list-table:: Counterexamples
   :header-rows: 1

   * - Rule removed
     - Case
     - What the model saw
   * - Tag correction of the head
     - ``murphi_tag_fix_same_cycle``
     - Lane 1 waits on lane 0, which allocates lane 1's row 0 counter. Lane 1 issues as a miss and would allocate a second copy of the counter.
   * - Tag correction of P
     - ``murphi_tag_fix_in_p``
     - As above, with the second update in P while the first allocates.
   * - Commit history at distance 4
     - ``murphi_victim_distance4``
     - The macro read of a victim's counter lands on the edge of its write-back and undefined data reaches the minimum.
   * - Victim forwarding
     - ``murphi_victim_forward``
     - A miss on a line just evicted reads the stale macro word, and its estimate differs from the sequential model.
   * - Partial dependence at distance 1
     - ``murphi_dependence_distance1``
     - The dependent update reaches A while its source is in B, and reads undefined data.
   * - Folds only before A
     - ``murphi_fold_after_a``
     - The target has passed B before its member can take the minimum.
   * - Allocating update always writes its way
     - ``murphi_alloc_unchanged``
     - The victim's value stays under the new tag, and the counter is wrong once the pipeline empties.
   * - Flush write-back
     - ``murphi_flush_writeback``
     - The drained image lacks the dirty line.
   * - Memory interconnect reset with the block
     - ``murphi_reset_stray_response``
     - A write response from before the reset reaches the idle drain.

The last case needs reset and write-response control, which the core format does not have, so the top-level testbench runs it from the steps in its comments.

Decisions
---------

The models needed these rules, which the plan did not state:

#. The marker request and its acceptance form one handshake in the cycle the intake takes the marker. A separate acknowledge can arrive after the marker has reached commit, and the epoch model then sees the commit in the wrong state.
#. A swap request during the reset clear is held and starts its swap when the clear finishes. Requests while reset is asserted do not exist, because the sources are in reset.
#. A way holding a line of the inactive copy counts as busy until the flush invalidates it, so a new-epoch miss on that set bypasses the cache. Every victim is then of the allocating update's copy.
#. The replacement picks an invalid way first, then the LRU way. A new line takes the LRU position, and a hit moves its way to the MRU position.
#. The P stage looks up tags with the tags of the cycle start. Every allocation, eviction and flush invalidation then repeats the lookup of every entry in P and in the head for the changed set, so a miss can become a hit as well as the reverse.
#. Forward selection looks at the B output, both commit history entries and every dirty victim from its allocating update's A stage to two cycles after its commit, and takes the youngest. A clean victim needs no forward, because the macro already holds its value.
#. The marker issues alone from slot 0. An update behind it in slot 1 waits for the next cycle.
#. The flush reads the data ways directly and does not contend with updates for the cache port.
#. Folds and partial dependences compare the copy bit with the index, so nothing crosses the marker.
#. A drain error count saturates, and the first failing address is captured per drain.

What the models leave out
-------------------------

* The hash, the intake skid buffer, the key FIFO, the reporter and its credits. Credits never stall issue in the pipeline model.
* The P stage match vectors. The model computes dependences and folds from the stage registers in I, which the RTL must match exactly.
* Tile words shared by two counters. The RAM wrapper hides them, so the macro is modelled per counter word.
* Saturation at 2^32-1 and weights above 2. Counters saturate at 3.
* Two markers in one run, and the drain in the pipeline model, which is one cycle that checks and clears the old copy.
* More than four updates, or more than three across a swap, because four updates across a swap with a wider index set ran past five minutes.
* In the epoch model, the counter values and the order of updates, which the pipeline model covers, and the configuration staging with its APPLY bit.

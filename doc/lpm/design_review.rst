=====================================
Titania-CMS LPM lookup design review
=====================================

Before any RTL was written, the lookup's plan was reviewed by a reviewer who had no part in it and got only the requirements and the plan. The reviewer worked concrete cases through the plan and reported the faults below, each with its failing case. The plan was fixed before the specification and the RTL were written. Every finding has a required test in ``make test``.

.. list-table::
   :header-rows: 1

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1. Large build, levels 4 to 14 own segments 0 to 10. Level 15 is emptied and its range written as first 12, count 8. No command runs, the level is empty and segments 12 to 19 overlap no other range, so the write is taken. An ``INSERT`` of a /64 whose stem hashes to 5 goes to segment 17, which wraps to segment 1 with a 4-bit segment number. Segment 1 belongs to level 5 and is never read for level 15, so the route is reported added and never found.
     - Serious
     - A range write is refused unless its count is 0 or a power of two and first + count is at most the number of segments, with overlap checked on that interval without wrap. The hash unit asserts that every stem's segment lies inside its level's range, and the segment asserts that at most one level owns it.
     - ``lpm_review_l1_large`` and ``lpm_review_l1_small``: range writes that run past the last segment, that wrap, that overlap, with a count that is not a power of two, on a level that holds nodes and while a command runs, each refused with ``PSLVERR`` and nothing changed. Then the case above with a legal range, every route found by lookups and by ``FIND``.
   * - L2. ``UPDATE_WAIT`` 0, L = 8. The command-time target gives 24 cycles, but ``CLEAR`` sweeps 128 rows with ready low, so it takes at least 128 + L cycles and costs the port at least 128 slots, against the claim that a command costs at most two.
     - Serious
     - ``CLEAR`` has its own bound, the deepest tile's rows + L + 8 cycles, and is exempt from the two-slot rule, which covers route commands. Its cycles are not counted as bubbles.
     - ``lpm_review_l2_large`` and ``lpm_review_l2_small``: ``CLEAR`` under full lookup load, its completion against its bound and its exact cycle, the ready-low cycles and the bubble count. The route-command bound is measured separately by ``lpm_target_command_time_large`` and ``lpm_target_command_time_small``.
   * - L3. Level 15 owns all 16 segments, 32,768 node entries. Every node needs a route entry, and the route table of 16,384 is first full at about 13,100 random routes, so node fill can never reach 70%. The small build fails the same way with a count of 4. "Capacity: 16,384 routes" also reads as routes stored, while two-bank inserts are first refused near 80%.
     - Minor
     - The node-fill figure is measured with the level owning at most 8 segments (large) or 2 (small). Capacity is stated as table sizes.
     - ``lpm_target_fill_routes_*``, ``lpm_target_fill_nodes_*`` and ``lpm_target_tables_*``, each printing its range setup.

The reviewer also checked, and found holding, lookups one slot ahead of and behind a write op on the same bucket, nested routes within a node and across levels, deletes that leave a shorter covering route, the default route under traffic, about 580 tiles for the large build, first refusals near 80% for the route table and 83% for one segment, the route-command bound and the idle rule. Stage P (deepest level, masking and the route hash) was estimated near 2.4 ns. ``make synth-lpm`` gives the whole large build a period of about 1.04 ns by its estimate, so stage P was not split.

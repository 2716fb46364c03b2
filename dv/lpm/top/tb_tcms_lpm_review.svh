// Review findings: range writes and the segment of a stem, CLEAR under load

  // Segment bits of a stem's node hash
  function automatic int unsigned segment_bits(ref_key_t key, int unsigned level);
    bit [31:0] crc = ref_node_crc(key, level);
    return int'((crc >> (2 * $clog2(SegmentBuckets))) & (Segments - 1));
  endfunction

  // A key whose stem at the level has the given segment bits
  function automatic ref_key_t key_with_segment_bits(int unsigned level, int unsigned bits);
    ref_key_t key;
    do key = random_key(); while (segment_bits(key, level) != bits);
    return key;
  endfunction

  // Every stored route looked up from the port, at full rate
  task automatic lookup_every_route();
    ref_key_t key;
    int unsigned length;
    int unsigned next_hop;
    for (int unsigned i = 0; i < model.stored_count(); i++) begin
      model.stored_at(i, key, length, next_hop);
      lkp_queue.push_back(key);
      lkp_queue.push_back(vary_below(key, length));
    end
    note($sformatf("looking up %0d keys of the %0d stored routes", lkp_queue.size(),
                   model.stored_count()));
    wait_lookups_done();
  endtask

  // Range write expected to be refused, with every range and count read back
  task automatic range_refused(string why, int unsigned level, int unsigned first,
                               int unsigned count);
    bit refused;
    range_set(level, first, count, refused);
    note($sformatf("RANGE_%0d first %0d count %0d (%s): %s", level, first, count, why,
                   refused ? "refused" : "taken"));
    if (!refused) fail($sformatf("RANGE_%0d write of first %0d count %0d (%s) was taken", level,
                                 first, count, why));
  endtask

  task automatic range_taken(string why, int unsigned level, int unsigned first,
                             int unsigned count);
    bit refused;
    range_set(level, first, count, refused);
    note($sformatf("RANGE_%0d first %0d count %0d (%s): %s", level, first, count, why,
                   refused ? "refused" : "taken"));
    if (refused) fail($sformatf("RANGE_%0d write of first %0d count %0d (%s) was refused", level,
                                first, count, why));
  endtask

  // Routes in every hashed level, so that every owned segment holds nodes
  task automatic fill_hashed_levels(int unsigned per_level);
    ref_result_t result;
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      for (int unsigned i = 0; i < per_level; i++) begin
        route_insert(random_key(), 4 * j + 1 + $urandom_range(3), $urandom_range(16'hFFFF),
                     result);
      end
    end
  endtask

  // Full-length routes of the last level with each segment-bits value
  task automatic insert_by_segment_bits(int unsigned level, int unsigned first,
                                        int unsigned count);
    ref_result_t result;
    ref_key_t key;
    logic [31:0] value;
    for (int unsigned bits = 0; bits < Segments; bits++) begin
      int unsigned segment = first + (bits & (count - 1));
      int unsigned nodes_before = model.segment_nodes(segment);
      key = key_with_segment_bits(level, bits);
      route_insert(key, KeyWidth, 16'h5000 + bits, result);
      if (result.code == REF_ADDED && model.segment_nodes(segment) != nodes_before + 1) begin
        fail($sformatf("model: stem with segment bits %0d not placed in segment %0d", bits,
                       segment));
      end
      apb_read(12'(RegSegmentNodes + 4 * segment), value);
      note($sformatf("/%0d route %s with segment bits %0d goes to segment %0d (%0d nodes)",
                     KeyWidth, key_text(key), bits, segment, value));
    end
  endtask

  // L1: refused range writes change nothing; a legal range on the last level
  task automatic test_review_l1();
    int unsigned last = Levels - 1;
    int unsigned other;
    bit refused;
    logic [31:0] value;
    ref_result_t result;
    if (HashedLevels < 2) begin
      fail("review L1 needs two hashed levels");
      finish_checks();
      return;
    end
    other = last - 1;
    lkp_mode = LkpGaps;
    load_routes(60);
    fill_hashed_levels(3);
    empty_level(last);
    read_counts();

    note("refused range writes on an empty level");
    range_refused("past the last segment", last, Segments - 1, 2);
    range_refused("past the last segment", last, Segments, 1);
    range_refused("past the last segment", last, 1, Segments);
    range_refused("wraps in four bits", last, Segments - 4, 8);
    range_refused("wraps in five bits", last, Segments, Segments);
    range_refused("wraps in five bits", last, 31, 1);
    range_refused("first past the end with count 0", last, Segments + 1, 0);
    range_refused("first past the end with count 0", last, 31, 0);
    range_refused("overlaps another level", last, model.range_first(other), 1);
    if (Segments >= 4) begin
      range_refused("overlaps another level", last, model.range_first(other) & ~1, 2);
      range_refused("overlaps two levels", last, 0, 4);
    end
    for (int unsigned count = 3; count < 32; count++) begin
      if ((count & (count - 1)) != 0) range_refused("count not a power of two", last, 0, count);
    end
    for (int unsigned count = 3; count <= Segments; count++) begin
      if ((count & (count - 1)) != 0 && count <= Segments) begin
        range_refused("count not a power of two", last, Segments - count, count);
      end
    end
    read_counts();

    note("refused range writes on levels that hold nodes");
    for (int unsigned j = DirectLevels; j < last; j++) begin
      if (model.nodes(j) != 0) begin
        range_refused("level holds nodes", j, model.range_first(j), model.range_count(j));
        range_refused("level holds nodes", j, 0, 0);
        range_refused("level holds nodes", j, Segments - 1, 1);
      end
    end

    note("refused range writes while busy");
    apb_write(RegUpdateWait, 255);
    lkp_mode = LkpFull;
    wait_cycles(3);
    cmd_send(OpFind, random_key(), KeyWidth, 0, refused);
    range_refused("busy", last, 0, 0);
    range_refused("busy", last, model.range_first(last), model.range_count(last));
    wait_command_done();
    apb_write(RegUpdateWait, UpdateWaitReset);
    lkp_mode = LkpGaps;
    read_counts();
    lookup_every_route();

    note("taken range writes at the limits");
    range_taken("count 0", last, 0, 0);
    range_taken("count 0 with first at the end", last, Segments, 0);
    if (HashedLevels <= Segments) range_taken("back to its reset range", last, HashedLevels - 1, 1);

    if (Segments < 4) begin
      finish_checks();
      return;
    end

    // The review's case: the other levels keep their reset segments
    note("the last level on a legal range past the other levels' segments");
    lkp_mode = LkpGaps;
    table_clear();
    for (int unsigned j = DirectLevels; j < last; j++) range_taken("reset segment", j, j - DirectLevels, 1);
    for (int unsigned i = 0; i < 4; i++) route_insert(random_key(), KeyWidth, 16'h0F00 + i, result);
    range_refused("level holds nodes", last, Segments - 4, 4);
    empty_level(last);
    if (KeyWidth == 64) begin
      range_refused("the review's range, past the last segment", last, 12, 8);
      range_taken("free segments", last, 12, 4);
      insert_by_segment_bits(last, 12, 4);
    end else begin
      range_refused("wraps", last, Segments - 1, 2);
      range_taken("own segment", last, Segments - 1, 1);
      insert_by_segment_bits(last, Segments - 1, 1);
    end
    fill_hashed_levels(4);
    read_counts();
    lookup_every_route();

    // Move the last level over the segments of emptied levels
    note("the last level on segments freed by other levels");
    table_clear();
    if (KeyWidth == 64) begin
      for (int unsigned j = 12; j < last; j++) range_taken("freed", j, 0, 0);
      range_taken("eight segments", last, 8, 8);
      insert_by_segment_bits(last, 8, 8);
    end else begin
      range_taken("freed", other, 0, 0);
      range_taken("two segments", last, Segments - 2, 2);
      insert_by_segment_bits(last, Segments - 2, 2);
    end
    fill_hashed_levels(4);
    read_counts();
    lookup_every_route();
    finish_checks();
  endtask

  // Send a command and measure its completion at the port: with only CMD_DONE
  // enabled and INT_STATUS clear, irq_o rises in the completion cycle. STATUS is
  // read two cycles before the completion and in it.
  task automatic measured_command(input int unsigned op, output bit refused,
                                  output longint measured);
    logic [31:0] value;
    longint access;
    longint done;
    apb_write(RegIntEnable, 32'h1 << IntDone);
    apb_write(RegIntStatus, 32'h1F);
    irq_rose_at = -1;
    apb_write_status(RegCmd, op, refused);
    measured = -1;
    if (refused) return;
    access = cmd_access;
    wait_done_known();
    done = cmd_done;
    apb_read(RegStatus, value, done - 3);
    apb_read(RegStatus, value, done - 1);
    while (irq_rose_at < 0 && cycle < done + 2000) @(negedge clk);
    measured = (irq_rose_at < 0) ? Never : irq_rose_at - access;
    apb_write(RegIntEnable, 0);
  endtask

  // L2: CLEAR under full lookup load against its bound
  task automatic test_review_l2();
    logic [31:0] value;
    bit refused;
    longint measured;
    longint low_before;
    longint bubbles_before;
    int unsigned waits[3] = '{0, 16, 255};
    load_routes(100);
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned wait_value = waits[round % 3];
      apb_write(RegUpdateWait, wait_value);
      lkp_mode = (round == 3) ? LkpGaps : LkpFull;
      focus_on = 1'b0;
      wait_cycles(4);
      apb_read(RegCounters + 4 * CntBubbles, value);
      low_before = ready_low_total;
      bubbles_before = bubbles_total;
      measured_command(OpClear, refused, measured);
      note($sformatf(
           "CLEAR at UPDATE_WAIT %0d, lookups %s: completion %0d cycles after the access (expected R + L + 2 = %0d, bound R + L + 8 = %0d), lkp_ready_o low in %0d cycles, %0d bubbles",
           wait_value, lkp_mode == LkpFull ? "at full rate" : "with gaps", measured,
           ClearRows + Latency + 2, ClearRows + Latency + 8, ready_low_total - low_before,
           bubbles_total - bubbles_before));
      if (measured != ClearRows + Latency + 2) fail("CLEAR completion not in cycle a + R + L + 2");
      if (measured > ClearRows + Latency + 8) fail("CLEAR completion past R + L + 8");
      if (lkp_mode == LkpFull && ready_low_total - low_before != ClearRows) begin
        fail($sformatf("lkp_ready_o low in %0d cycles of the CLEAR, expected R = %0d",
                       ready_low_total - low_before, ClearRows));
      end
      apb_read(RegCounters + 4 * CntBubbles, value);
      if (bubbles_total != bubbles_before) fail("the CLEAR was counted as bubbles");
      lkp_mode = LkpOff;
      wait_lookups_done();
      load_routes(40);
    end

    // Route commands at UPDATE_WAIT 0, measured separately
    note("route commands at UPDATE_WAIT 0 under full load");
    apb_write(RegUpdateWait, 0);
    lkp_mode = LkpFull;
    for (int unsigned op = OpInsert; op <= OpLookup; op++) begin
      ref_key_t key;
      int unsigned length;
      pick_known(key, length);
      if (op == OpInsert) realistic_route(key, length);
      low_before = ready_low_total;
      set_operands(key, length, 16'h3333, 1'b1, 1'b1);
      measured_command(op, refused, measured);
      note($sformatf("command %0d: completion %0d cycles after the access (bound 2L + 8 = %0d), %0d bubbles",
                     op, measured, 2 * Latency + 8, ready_low_total - low_before));
      if (measured > 2 * Latency + 8) fail("route command past its bound");
    end
    apb_write(RegUpdateWait, UpdateWaitReset);
    finish_checks();
  endtask

  `TCMS_LPM_TEST("lpm_review_l1", test_review_l1())
  `TCMS_LPM_TEST("lpm_review_l2", test_review_l2())

// Target tests of the measured figures

  localparam longint unsigned TargetLookups = 64'd1_000_000;
  localparam int unsigned TargetLatencyMax = 16;
  localparam int unsigned TargetIdleAfter = 16;
  localparam int unsigned TargetIdleCycles = 256;
  localparam int unsigned TargetIdleLongCycles = 4000;
  localparam real TargetFill = 0.70;
  localparam int unsigned TargetCommandSpacing = 64;

  // A stored route of length 1 or more, or a fresh one when none is stored
  function automatic void pick_stored(output ref_key_t key, output int unsigned length);
    int unsigned next_hop;
    int unsigned stored = model.stored_count();
    int unsigned first = model.default_set() ? 1 : 0;
    if (stored <= first) begin
      realistic_route(key, length);
      return;
    end
    model.stored_at($urandom_range(stored - 1, first), key, length, next_hop);
  endfunction

  function automatic string percent(longint unsigned part, longint unsigned whole);
    return $sformatf("%0.1f%%", 100.0 * real'(part) / real'(whole));
  endfunction

  // ------------------------------------------------------------------
  // Throughput and latency
  // ------------------------------------------------------------------

  // One lookup per cycle over a million random keys, with route commands in the run
  task automatic test_target_throughput();
    longint unsigned lookups = TargetLookups;
    int unsigned table_routes = (KeyWidth == 64) ? 4000 : 3000;
    int unsigned command_every = 20000;
    longint unsigned accepted_before;
    longint unsigned low_before;
    longint unsigned bubbles_before;
    longint unsigned clear_before;
    longint unsigned valid_low_before;
    longint unsigned responses_before;
    longint first;
    longint last;
    longint next_command;
    longint next_note;
    longint span;
    longint unsigned low;
    longint unsigned bubbles;
    longint unsigned clears;
    longint unsigned valid_low;
    int unsigned commands = 0;
    ref_key_t key;
    int unsigned length;
    bit refused;
    void'($value$plusargs("lookups=%d", lookups));
    void'($value$plusargs("routes=%d", table_routes));
    void'($value$plusargs("command_every=%d", command_every));
    load_routes(table_routes);
    note($sformatf("table of %0d routes (%0d nodes in the last level); %0d lookups at full rate, a route command every %0d cycles",
                   model.routes(), model.nodes(Levels - 1), lookups, command_every));

    // Run from the first acceptance
    accepted_before = accepted_total;
    responses_before = responses_total;
    random_key_percent = 30;
    lkp_budget = lookups;
    lkp_mode = LkpFull;
    while (accepted_total == accepted_before) @(negedge clk);
    first = last_accept;
    low_before = ready_low_total;
    bubbles_before = bubbles_total;
    clear_before = clear_low_total;
    valid_low_before = valid_low_total;
    next_command = first + command_every;
    next_note = first + 100000;
    while (accepted_total - accepted_before < lookups) begin
      @(negedge clk);
      if (cycle >= next_command && !cmd_active) begin
        if (commands % 2 == 0) realistic_route(key, length);
        else pick_stored(key, length);
        cmd_send((commands % 2 == 0) ? OpInsert : OpDelete, key, length, $urandom_range(16'hFFFF),
                 refused);
        commands++;
        next_command += command_every;
      end
      if (cycle >= next_note) begin
        note($sformatf("%0d lookups accepted", accepted_total - accepted_before));
        next_note += 100000;
      end
    end
    last = last_accept;
    span = last - first + 1;
    low = ready_low_total - low_before;
    bubbles = bubbles_total - bubbles_before;
    clears = clear_low_total - clear_before;
    valid_low = valid_low_total - valid_low_before;
    wait_lookups_done();
    wait_command_done();
    note($sformatf(
         "lookups per cycle: %0.6f (%0d accepted in the %0d cycles from cycle %0d to %0d), lkp_valid_i low in %0d of them",
         real'(lookups) / real'(span), lookups, span, first, last, valid_low));
    note($sformatf(
         "lkp_ready_o low in %0d cycles: %0d bubbles of %0d route commands, %0d clear cycles; accepted per cycle outside them %0.6f",
         low, bubbles, commands, clears, real'(lookups) / real'(span - bubbles - clears)));
    note($sformatf("%0d responses checked against the model, each %0d cycles after acceptance",
                   responses_total - responses_before, Latency));
    if (valid_low != 0) fail("lkp_valid_i was low inside the run");
    if (lookups + low != span) fail("accepted lookups and low-ready cycles do not fill the run");
    if (low != bubbles + clears) fail("lkp_ready_o low outside bubbles and clears");
    finish_checks();
  endtask

  // Latency of every response, measured at the port
  task automatic test_target_latency();
    load_routes(200);
    latency_on = 1'b1;
    note("lookups with gaps, then at full rate, with route commands");
    lkp_mode = LkpGaps;
    for (int unsigned i = 0; i < 40; i++) random_action(20);
    lkp_mode = LkpFull;
    for (int unsigned i = 0; i < 40; i++) random_action(20);
    wait_lookups_done();
    latency_on = 1'b0;
    note($sformatf("latency: %0d responses, each from %0d to %0d cycles after acceptance (L = %0d, at most %0d)",
                   latency_count, latency_min, latency_max, Latency, TargetLatencyMax));
    if (latency_count == 0) fail("no response measured");
    if (latency_min != Latency || latency_max != Latency) fail("latency is not L for every lookup");
    if (Latency > TargetLatencyMax) fail("L is above 16");
    if (latency_accepts.size() != 0) fail("lookups without a response");
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // Hitless update and command time
  // ------------------------------------------------------------------

  // An INSERT or DELETE every 64 cycles under full lookup load
  task automatic test_target_hitless();
    int unsigned commands = 600;
    longint access;
    longint unsigned low_before;
    longint unsigned bubbles_before;
    longint unsigned windows_before;
    longint unsigned old_before;
    longint unsigned new_before;
    longint unsigned expected_slots = 0;
    int unsigned changing = 0;
    int unsigned draw;
    ref_key_t key;
    int unsigned length;
    int unsigned op;
    bit refused;
    logic [31:0] value;
    void'($value$plusargs("commands=%d", commands));
    load_routes(1000);
    apb_write(RegUpdateWait, UpdateWaitReset);
    apb_read(RegCounters + 4 * CntBubbles, value);
    focus_percent = 50;
    lkp_mode = LkpFull;
    wait_cycles(8);
    low_before = ready_low_total;
    bubbles_before = bubbles_total;
    windows_before = window_lookups;
    old_before = window_old_seen;
    new_before = window_new_seen;
    access = cycle + 12;
    for (int unsigned k = 0; k < commands; k++) begin
      draw = $urandom_range(99);
      op = OpInsert;
      if (draw < 45) begin
        realistic_route(key, length);
      end else if (draw < 60) begin
        pick_stored(key, length);
      end else if (draw < 90) begin
        pick_stored(key, length);
        op = OpDelete;
      end else if (draw < 95) begin
        realistic_route(key, length);
        op = OpDelete;
      end else begin
        pick_stored(key, length);
        op = OpFind;
      end
      set_operands(key, length, $urandom_range(16'hFFFF), 1'b1, op == OpInsert);
      wait_until(access - 1);
      focus(key, length);
      apb_write_status(RegCmd, op, refused, access - 1);
      if (refused) fail($sformatf("command %0d of the run refused", k));
      if (cmd_changes) changing++;
      expected_slots += cmd_changes ? 2 : 1;
      if (op == OpInsert && cmd_result.code == REF_ADDED) remember_route(key, length);
      access += TargetCommandSpacing;
      if (k % 100 == 99) note($sformatf("%0d commands", k + 1));
    end
    wait_command_done();
    wait_cycles(2);
    focus_on = 1'b0;
    note($sformatf(
         "hitless: %0d commands every %0d cycles at UPDATE_WAIT %0d, %0d changing; lkp_ready_o low in %0d cycles, expected %0d (two per changing command, one per other)",
         commands, TargetCommandSpacing, UpdateWaitReset, changing, ready_low_total - low_before,
         expected_slots));
    note($sformatf(
         "hitless: %0d lookups inside commands, %0d saw the route set before a command and %0d after it where the two differ",
         window_lookups - windows_before, window_old_seen - old_before,
         window_new_seen - new_before));
    if (ready_low_total - low_before != expected_slots) fail("the port lost other than the engine's slots");
    if (bubbles_total - bubbles_before != expected_slots) fail("bubbles other than the engine's slots");
    apb_read(RegCounters + 4 * CntBubbles, value);
    finish_checks();
  endtask

  // Completion of each command kind at UPDATE_WAIT 0, 1, 16 and 255 under full load
  task automatic test_target_command_time();
    int unsigned waits[4] = '{0, 1, 16, 255};
    string kinds[8] = '{"INSERT new", "INSERT replace", "INSERT full", "DELETE", "DELETE missing",
                        "FIND", "FIND missing", "LOOKUP"};
    ref_key_t key;
    int unsigned length;
    int unsigned op;
    bit refused;
    longint measured;
    longint low_before;
    longint expected;
    longint bound;
    int unsigned slots;
    int unsigned full_level = Levels - 1;
    load_routes(200);
    if (HashedLevels != 0) begin
      empty_level(full_level);
      range_set(full_level, 0, 0, refused);
    end
    lkp_mode = LkpFull;
    foreach (waits[w]) begin
      apb_write(RegUpdateWait, waits[w]);
      for (int unsigned kind = 0; kind < 8; kind++) begin
        op = OpInsert;
        case (kind)
          0: begin
            do realistic_route(key, length);
            while (HashedLevels != 0 && length != 0 && (length - 1) / 4 == full_level);
          end
          1: pick_stored(key, length);
          2: begin
            key = random_key();
            length = KeyWidth;
            if (HashedLevels == 0) continue;
          end
          3: begin
            pick_stored(key, length);
            op = OpDelete;
          end
          4: begin
            key = random_key();
            length = KeyWidth;
            op = OpDelete;
          end
          5: begin
            pick_stored(key, length);
            op = OpFind;
          end
          6: begin
            key = random_key();
            length = KeyWidth;
            op = OpFind;
          end
          default: begin
            pick_stored(key, length);
            key = vary_below(key, length);
            op = OpLookup;
          end
        endcase
        set_operands(key, length, $urandom_range(16'hFFFF), 1'b1, op == OpInsert);
        wait_cycles(2);
        low_before = ready_low_total;
        measured_command(op, refused, measured);
        expected = cmd_changes ? 2 * waits[w] + 2 * Latency + 5 : waits[w] + Latency + 3;
        bound = 2 * waits[w] + 2 * Latency + 8;
        slots = ready_low_total - low_before;
        note($sformatf(
             "UPDATE_WAIT %0d, %s (%s): completion %0d cycles after the access, expected %0d, bound %0d; %0d bubbles",
             waits[w], kinds[kind], cmd_changes ? "with a write" : "without a write", measured,
             expected, bound, slots));
        if (measured > bound) fail("command time past its bound");
        if (measured != expected) fail("command time not as the command timing gives");
        if (slots != (cmd_changes ? 2 : 1)) fail("bubbles other than the command's ops");
        if (op == OpInsert && cmd_result.code == REF_ADDED) remember_route(key, length);
      end

      // CLEAR, then the table again
      low_before = ready_low_total;
      measured_command(OpClear, refused, measured);
      note($sformatf(
           "UPDATE_WAIT %0d, CLEAR: completion %0d cycles after the access, expected R + L + 2 = %0d, bound R + L + 8 = %0d; lkp_ready_o low in %0d cycles",
           waits[w], measured, ClearRows + Latency + 2, ClearRows + Latency + 8,
           ready_low_total - low_before));
      if (measured > ClearRows + Latency + 8) fail("CLEAR time past its bound");
      apb_write(RegUpdateWait, 0);
      load_routes(100);
    end
    apb_write(RegUpdateWait, UpdateWaitReset);
    finish_checks();
  endtask

  // ------------------------------------------------------------------
  // Table sizes and fill
  // ------------------------------------------------------------------

  // Give one hashed level a range, every other one none
  task automatic own_segments(int unsigned level, int unsigned first, int unsigned count);
    bit refused;
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      if (j != level) begin
        range_set(j, 0, 0, refused);
        if (refused) fail($sformatf("RANGE_%0d could not be emptied", j));
      end
    end
    range_set(level, first, count, refused);
    if (refused) fail($sformatf("RANGE_%0d first %0d count %0d refused", level, first, count));
    note($sformatf("range setup: level %0d owns segments %0d to %0d, every other hashed level owns none",
                   level, first, first + count - 1));
  endtask

  // Insert fresh routes until the first FULL; returns the count of attempts
  task automatic fill_until_full(input int unsigned min_length, input int unsigned max_length,
                                 input int unsigned limit, output int unsigned attempts);
    ref_result_t result;
    int unsigned length;
    attempts = 0;
    do begin
      length = $urandom_range(max_length, min_length);
      route_insert(random_key(), length, 16'h0F0F, result);
      attempts++;
      if (attempts % 1000 == 0) begin
        note($sformatf("%0d inserts, %0d routes, %0d nodes in the last level", attempts,
                       model.routes(), model.nodes(Levels - 1)));
      end
    end while (result.code != REF_FULL && attempts < limit && errors == 0);
  endtask

  // Random routes of one length fill the route table, or a level's node entries
  task automatic test_target_fill();
    string which = "routes";
    int unsigned level = Levels - 1;
    int unsigned owned;
    int unsigned attempts;
    longint unsigned stored;
    longint unsigned size;
    real share;
    logic [31:0] value;
    void'($value$plusargs("fill=%s", which));
    if (HashedLevels == 0) begin
      fail("the fill test needs a hashed level");
      finish_checks();
      return;
    end
    owned = (which == "nodes") ? Segments / 2 : Segments;
    void'($value$plusargs("fill_segments=%d", owned));
    own_segments(level, 0, owned);
    note($sformatf("filling with random /%0d routes until the first FULL", KeyWidth));
    fill_until_full(KeyWidth, KeyWidth, 4 * RouteEntries, attempts);
    apb_read(RegRoutes, value);
    apb_read(12'(RegNodes + 4 * level), value);
    if (which == "nodes") begin
      stored = model.nodes(level);
      size = owned * SegmentEntries;
    end else begin
      stored = model.routes();
      size = RouteEntries;
    end
    share = real'(stored) / real'(size);
    note($sformatf(
         "fill of %s: %0d of %0d entries (%s) stored at the first FULL, after %0d inserts; %0d routes, %0d nodes",
         which == "nodes" ? "the level's node entries" : "the route table", stored, size,
         percent(stored, size), attempts, model.routes(), model.nodes(level)));
    if (share < TargetFill) fail($sformatf("fill below %0.0f%%", 100.0 * TargetFill));
    finish_checks();
  endtask

  // Table sizes: insert far past the first FULL, the stored count never above the size
  task automatic test_target_tables();
    string which = "routes";
    int unsigned segment_first = 0;
    int unsigned segment_last = Segments - 1;
    int unsigned level = Levels - 1;
    logic [31:0] value;
    void'($value$plusargs("table=%s", which));
    void'($value$plusargs("segment_first=%d", segment_first));
    void'($value$plusargs("segment_last=%d", segment_last));
    if (which == "routes") begin
      table_fill_run("the route table", RouteEntries, -1, (DirectLevels >= 4) ? 9 : 1,
                     (DirectLevels >= 4) ? 16 : KeyWidth);
    end else begin
      for (int unsigned s = segment_first; s <= segment_last && s < Segments; s++) begin
        table_clear();
        own_segments(level, s, 1);
        table_fill_run($sformatf("segment %0d", s), SegmentEntries, s, KeyWidth, KeyWidth);
        sample_finds(64);
      end
    end
    finish_checks();
  endtask

  // FIND of some stored routes
  task automatic sample_finds(int unsigned count);
    ref_key_t key;
    int unsigned length;
    ref_result_t result;
    for (int unsigned i = 0; i < count; i++) begin
      pick_stored(key, length);
      route_find(key, length, result);
      if (result.code != REF_FOUND) fail("model: a stored route was not found");
    end
  endtask

  // Insert until a run of FULLs; the model predicts each, the count stays in the size
  task automatic table_fill_run(string label, int unsigned size, int segment,
                                int unsigned min_length, int unsigned max_length);
    ref_result_t result;
    int unsigned attempts = 0;
    int unsigned fulls = 0;
    int unsigned full_run = 0;
    int unsigned at_first_full = 0;
    int unsigned stored;
    int unsigned most = 0;
    logic [31:0] value;
    while (full_run < 48 && attempts < 2 * size && errors == 0) begin
      route_insert(random_key(), $urandom_range(max_length, min_length), 16'h0A0A, result);
      attempts++;
      stored = (segment < 0) ? model.routes() : model.segment_nodes(segment);
      if (stored > most) most = stored;
      if (result.code == REF_FULL) begin
        if (fulls == 0) at_first_full = stored;
        fulls++;
        full_run++;
      end else begin
        full_run = 0;
      end
      if (attempts % 512 == 0) begin
        if (segment < 0) apb_read(RegRoutes, value);
        else apb_read(12'(RegSegmentNodes + 4 * segment), value);
      end
      if (stored > size) fail($sformatf("%s holds %0d entries, above its size %0d", label, stored,
                                        size));
    end
    if (segment < 0) apb_read(RegRoutes, value);
    else apb_read(12'(RegSegmentNodes + 4 * segment), value);
    note($sformatf(
         "table size of %s: %0d entries; first FULL at %0d (%s), %0d stored after %0d inserts and %0d FULLs (%s), never above the size",
         label, size, at_first_full, percent(at_first_full, size), stored, attempts, fulls,
         percent(stored, size)));
    if (fulls == 0) fail($sformatf("%s was never full", label));
    if (most > size) fail($sformatf("%s went above its size", label));
  endtask

  // ------------------------------------------------------------------
  // Reads and idle
  // ------------------------------------------------------------------

  // Wrapper read enables against the read rule on a random workload
  task automatic test_target_reads();
    longint unsigned seen;
    lkp_mode = LkpGaps;
    load_routes(400);
    wait_quiet();
    check_reads(" after loading under lookups");
    lkp_mode = LkpGaps;
    lkp_budget = 50000;
    wait (lkp_budget == 0);
    wait_quiet();
    check_reads(" after lookups with gaps");
    lkp_budget = -1;
    lkp_mode = LkpFull;
    for (int unsigned i = 0; i < 300; i++) random_action(20);
    wait_quiet();
    seen = tcms_salu_enable_probe_pkg::ram_reads - reads_base;
    note($sformatf("reads: %0d wrapper read enables on %0d lookups and %0d commands, %0d by the read rule",
                   seen, accepted_total, commands_total, reads_expected));
    check_reads(" after commands under full load");
    finish_checks();
  endtask

  function automatic longint latest_activity();
    longint latest = release_cycle + ClearRows + Latency + 1;
    if (last_accept > latest) latest = last_accept;
    if (last_apb_access > latest) latest = last_apb_access;
    if (last_done > latest) latest = last_done;
    if (cmd_active) latest = Never;
    return latest;
  endfunction

  // No enable from 16 cycles after the last activity, for a window of cycles
  task automatic idle_window(string label, int unsigned length = TargetIdleCycles);
    longint since;
    longint start;
    longint unsigned levels;
    longint unsigned enables;
    longint unsigned transfers;
    longint unsigned accepts;
    wait_lookups_done();
    wait_command_done();
    since = latest_activity();
    start = since + TargetIdleAfter;
    if (cycle > start) start = cycle;
    wait_until(start);
    transfers = apb_transfers;
    accepts = accepted_total;
    levels = tcms_salu_enable_probe_pkg::all_levels();
    enables = tcms_salu_enable_probe_pkg::all_enables();
    wait_until(start + length);
    levels = tcms_salu_enable_probe_pkg::all_levels() - levels;
    enables = tcms_salu_enable_probe_pkg::all_enables() - enables;
    note($sformatf("idle %s: last activity in cycle %0d, %0d enables in cycles %0d to %0d",
                   label, since, levels, start, start + length - 1));
    if (apb_transfers != transfers || accepted_total != accepts) begin
      fail($sformatf("idle %s: activity inside the window", label));
    end
    if (levels != 0 || enables != 0) begin
      fail($sformatf("idle %s: %0d enables in %0d idle cycles: %s", label, levels, length,
                     tcms_salu_enable_probe_pkg::summary()));
    end
  endtask

  task automatic test_target_idle();
    ref_key_t key;
    int unsigned length;
    ref_result_t result;
    logic [31:0] value;
    bit refused;
    longint unsigned enables_before;
    check_equal("idle: test_en_i", test_en, 0);
    if (tcms_salu_enable_probe_pkg::ram_probes == 0) fail("idle: no RAM wrapper probe bound");
    if (tcms_salu_enable_probe_pkg::pipe_probes == 0) fail("idle: no pipeline register probe bound");
    if (tcms_salu_enable_probe_pkg::gate_probes == 0) fail("idle: no clock gate probe bound");
    note($sformatf("idle: probes on %0d RAM wrappers, %0d pipeline registers, %0d clock gates",
                   tcms_salu_enable_probe_pkg::ram_probes, tcms_salu_enable_probe_pkg::pipe_probes,
                   tcms_salu_enable_probe_pkg::gate_probes));
    idle_window("after the clear after reset");

    // Route commands with the port idle; RESULT is read after each window
    load_routes(50);
    idle_window("after inserts");
    for (int unsigned op = OpInsert; op <= OpClear; op++) begin
      pick_stored(key, length);
      if (op == OpInsert) realistic_route(key, length);
      cmd_send(op, key, length, $urandom_range(16'hFFFF), refused);
      idle_window($sformatf("after command %0d", op));
      apb_read(RegResult, value);
      idle_window("after a RESULT read");
    end
    load_routes(50);

    // Lookups, which the probe must see
    enables_before = tcms_salu_enable_probe_pkg::all_enables();
    lkp_mode = LkpFull;
    lkp_budget = 500;
    wait (lkp_budget == 0);
    wait_lookups_done();
    if (tcms_salu_enable_probe_pkg::all_enables() == enables_before) fail("idle: no enables seen under lookups");
    idle_window("after lookups at full rate");
    lkp_budget = 300;
    lkp_mode = LkpGaps;
    wait (lkp_budget == 0);
    idle_window("after lookups with gaps");
    lkp_budget = 300;
    lkp_mode = LkpFull;
    pick_stored(key, length);
    cmd_send(OpDelete, key, length, 0, refused);
    wait (lkp_budget == 0);
    idle_window("after a DELETE under lookups");
    lkp_budget = -1;

    // Registers, refusals and range writes
    apb_read(RegRoutes, value);
    apb_write(RegCounters + 4 * CntLookups, 0);
    apb_write(RegIntStatus, 32'h1F);
    idle_window("after register accesses");
    apb_read(12'hFFC, value);
    idle_window("after an unmapped access");
    apb_write_status(RegCmd, 7, refused);
    idle_window("after a refused command");
    if (HashedLevels != 0) begin
      range_set(DirectLevels, 0, 3, refused);
      idle_window("after a refused range write");
      empty_level(Levels - 1);
      range_set(Levels - 1, model.range_first(Levels - 1), model.range_count(Levels - 1),
                refused);
      idle_window("after a range write");
    end

    // Reset under lookups, then a long window
    lkp_mode = LkpFull;
    wait_cycles(20);
    reset_release(3);
    lkp_mode = LkpOff;
    wait_ready();
    idle_window("after a reset and its clear", TargetIdleLongCycles);
    finish_checks();
  endtask

  `TCMS_LPM_TEST("lpm_target_throughput", test_target_throughput())
  `TCMS_LPM_TEST("lpm_target_latency", test_target_latency())
  `TCMS_LPM_TEST("lpm_target_hitless", test_target_hitless())
  `TCMS_LPM_TEST("lpm_target_command_time", test_target_command_time())
  `TCMS_LPM_TEST("lpm_target_fill", test_target_fill())
  `TCMS_LPM_TEST("lpm_target_tables", test_target_tables())
  `TCMS_LPM_TEST("lpm_target_reads", test_target_reads())
  `TCMS_LPM_TEST("lpm_target_idle", test_target_idle())

// Directed tests: smoke, registers, commands, refusals and races

  // Mapped register words of the build
  function automatic void mapped_registers(ref logic [11:0] list[$]);
    list.delete();
    for (int unsigned word = 0; word < 4096; word += 4) begin
      if (reg_mapped(12'(word))) list.push_back(12'(word));
    end
  endfunction

  task automatic read_all_registers();
    logic [11:0] list[$];
    logic [31:0] value;
    mapped_registers(list);
    foreach (list[i]) apb_read(list[i], value);
  endtask

  // Wait until the command's last op has entered and its completion is known
  task automatic wait_done_known();
    int unsigned limit = WaitLimit;
    while (cmd_active && cmd_done == Never && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("the command's last op never entered");
  endtask

  // Routes of the build's own address family
  function automatic ref_key_t family_key(int unsigned index);
    ref_key_t key;
    if (KeyWidth == 64) key = 64'h2001_0DB8_0000_0000 | (ref_key_t'(index) << 20);
    else if (KeyWidth == 32) key = 64'h0A00_0000 | (ref_key_t'(index) << 8);
    else key = ref_key_t'(index) << (KeyWidth - 6);
    return key & KeyMask;
  endfunction

  // Lengths of a nested chain in the family
  function automatic int unsigned chain_length(int unsigned step);
    int unsigned lengths[4];
    if (KeyWidth == 64) lengths = '{32, 48, 56, 64};
    else if (KeyWidth == 32) lengths = '{8, 16, 24, 32};
    else lengths = '{3, 6, 9, 12};
    return lengths[step];
  endfunction

  // Delete every stored route of one level
  task automatic empty_level(int unsigned level);
    ref_key_t keys[$];
    int unsigned lengths[$];
    ref_key_t key;
    int unsigned length;
    int unsigned next_hop;
    ref_result_t result;
    for (int unsigned i = 0; i < model.stored_count(); i++) begin
      model.stored_at(i, key, length, next_hop);
      if (length != 0 && (length - 1) / 4 == level) begin
        keys.push_back(key);
        lengths.push_back(length);
      end
    end
    foreach (keys[i]) route_delete(keys[i], lengths[i], result);
  endtask

  // Smoke: identity, a nested chain, lookups with gaps and at full rate, the end checks
  task automatic test_smoke();
    logic [31:0] value;
    ref_result_t result;
    ref_key_t base = family_key(5);
    apb_read(RegId, value);
    apb_read(RegParams, value);
    note($sformatf("PARAMS 0x%08h", value));
    apb_read(RegStatus, value);

    // Default route and a nested chain under one key
    route_insert(0, 0, 16'h00DF, result);
    for (int unsigned step = 0; step < 4; step++) begin
      route_insert(base, chain_length(step), 16'h0100 + step, result);
    end
    route_insert(family_key(9), chain_length(2), 16'h0209, result);

    // Lookups with gaps, then at full rate
    note("lookups with gaps");
    lkp_mode = LkpGaps;
    lkp_budget = 300;
    wait (lkp_budget == 0);
    note("lookups at full rate");
    lkp_mode = LkpFull;
    lkp_budget = 300;
    wait (lkp_budget == 0);
    wait_lookups_done();

    // Each command kind once
    route_find(base, chain_length(2), result);
    route_lookup(vary_below(base, chain_length(3)), result);
    route_delete(base, chain_length(3), result);
    route_lookup(vary_below(base, chain_length(3)), result);
    lkp_mode = LkpFull;
    lkp_budget = 200;
    wait (lkp_budget == 0);
    finish_checks();
  endtask

  // Register map: reset values, access types, unmapped addresses
  task automatic test_registers();
    logic [11:0] list[$];
    logic [31:0] value;
    bit slverr;
    ref_result_t result;

    note("reset values of every mapped register");
    read_all_registers();

    note("read-write registers");
    for (int unsigned round = 0; round < 6; round++) begin
      apb_write(RegIntEnable, $urandom);
      apb_write(RegUpdateWait, $urandom);
      apb_write(RegKeyLo, $urandom);
      apb_write(RegKeyHi, $urandom);
      apb_write(RegLength, $urandom);
      apb_write(RegNextHop, $urandom);
      apb_read(RegIntEnable, value);
      apb_read(RegUpdateWait, value);
      apb_read(RegKeyLo, value);
      apb_read(RegKeyHi, value);
      apb_read(RegLength, value);
      apb_read(RegNextHop, value);
    end
    apb_write(RegIntEnable, 0);

    note("read-only registers ignore writes");
    mapped_registers(list);
    foreach (list[i]) begin
      if (list[i] inside {RegId, RegParams, RegStatus, RegResult, RegRoutes} ||
          list[i] >= RegNodes) begin
        apb_write(list[i], $urandom);
        apb_read(list[i], value);
      end
    end
    apb_write(RegCmd, 32'hFFFF_FFF8);
    apb_read(RegCmd, value);

    note("address bits 1 and 0 are ignored");
    for (int unsigned low = 1; low < 4; low++) begin
      apb_read(12'(RegId + low), value);
      apb_read(12'(RegParams + low), value);
      apb_write(12'(RegNextHop + low), $urandom);
      apb_read(12'(RegNextHop + low), value);
      apb_read(12'(RegNodes + 4 * (Levels - 1) + low), value);
    end

    note("every unmapped address reads 0 with PSLVERR and ignores writes");
    for (int unsigned word = 0; word < 4096; word += 4) begin
      if (!reg_mapped(12'(word))) begin
        apb_write_status(12'(word + $urandom_range(3)), $urandom, slverr);
        apb_read(12'(word), value);
      end
    end
    read_all_registers();

    note("counters clear on a write of any value");
    route_insert(family_key(1), chain_length(1), 16'h1111, result);
    route_find(family_key(2), chain_length(1), result);
    lkp_mode = LkpFull;
    lkp_budget = 100;
    wait (lkp_budget == 0);
    wait_quiet();
    for (int unsigned k = 0; k < CounterCount; k++) apb_read(12'(RegCounters + 4 * k), value);
    for (int unsigned k = 0; k < CounterCount; k++) apb_write(12'(RegCounters + 4 * k), $urandom);
    for (int unsigned k = 0; k < CounterCount; k++) apb_read(12'(RegCounters + 4 * k), value);

    note("INT_STATUS clears bit by bit on a write of 1");
    apb_write_status(RegCmd, OpClear + 1, slverr);
    if (HashedLevels != 0) range_set(DirectLevels, 0, 3, slverr);
    route_delete(family_key(3), chain_length(1), result);
    apb_write(RegIntEnable, 32'h1F);
    apb_read(RegIntStatus, value);
    for (int unsigned b = 0; b < IntBits; b++) begin
      apb_write(RegIntStatus, 32'hFFFF_FFE0 | (32'h1 << b));
      apb_read(RegIntStatus, value);
    end
    apb_write(RegIntEnable, 0);
    finish_checks();
  endtask

  // Every command and result, with the interrupt enabled
  task automatic test_commands();
    ref_result_t result;
    logic [31:0] value;
    bit refused;
    ref_key_t base = family_key(7);
    ref_key_t deep = vary_below(base, chain_length(3));
    apb_write(RegIntEnable, 32'h07);

    note("OP 0 does nothing");
    apb_write_status(RegCmd, OpNone, refused);
    apb_write_status(RegCmd, 32'hFFFF_FFF8, refused);
    apb_read(RegStatus, value);
    apb_read(RegResult, value);

    note("INSERT, REPLACED, FIND, LOOKUP, DELETE of one route, key bits below its length ignored");
    route_insert(vary_below(base, chain_length(2)), chain_length(2), 16'hA001, result);
    route_insert(vary_below(base, chain_length(2)), chain_length(2), 16'hA002, result);
    route_find(vary_below(base, chain_length(2)), chain_length(2), result);
    route_find(base, chain_length(1), result);
    route_lookup(deep, result);
    route_delete(vary_below(base, chain_length(2)), chain_length(2), result);
    route_delete(base, chain_length(2), result);
    route_find(base, chain_length(2), result);
    route_lookup(deep, result);

    note("default route: ADDED, REPLACED, LOOKUP through it, DELETED, NOT_FOUND");
    route_insert(random_key(), 0, 16'hD001, result);
    route_insert(random_key(), 0, 16'hD002, result);
    route_find(random_key(), 0, result);
    route_lookup(deep, result);
    apb_read(RegStatus, value);
    route_delete(random_key(), 0, result);
    route_delete(random_key(), 0, result);
    route_find(random_key(), 0, result);
    apb_read(RegStatus, value);

    note("full-length routes and the shortest ones");
    route_insert(deep, KeyWidth, 16'hF00F, result);
    route_insert(deep ^ 1, KeyWidth, 16'hF00E, result);
    route_insert(deep, 1, 16'h0001, result);
    route_insert(~deep, 1, 16'h0002, result);
    route_lookup(deep, result);
    route_lookup(deep ^ 1, result);
    route_lookup(deep ^ 2, result);
    route_lookup(~deep, result);

    note("nested chain, deletes that leave a shorter covering route, deletes that free a node");
    route_insert(0, 0, 16'hDEF0, result);
    for (int unsigned step = 0; step < 4; step++) begin
      route_insert(base, chain_length(step), 16'hC000 + step, result);
    end
    for (int step = 3; step >= 0; step--) begin
      route_lookup(deep, result);
      read_counts();
      route_delete(base, chain_length(step), result);
    end
    route_lookup(deep, result);
    read_counts();

    note("routes of every length under one key");
    for (int unsigned length = 0; length <= KeyWidth; length++) begin
      route_insert(deep, length, 16'h4000 + length, result);
    end
    read_counts();
    for (int unsigned length = 0; length <= KeyWidth; length++) begin
      route_lookup(deep ^ ((length == 0) ? 0 : (ref_key_t'(1) << (KeyWidth - length))), result);
    end
    lkp_mode = LkpGaps;
    focus_on = 1'b1;
    focus_key = deep;
    focus_length = KeyWidth;
    focus_percent = 90;
    lkp_budget = 400;
    wait (lkp_budget == 0);
    wait_lookups_done();
    focus_on = 1'b0;
    for (int unsigned length = 0; length <= KeyWidth; length += 3) begin
      route_delete(deep, length, result);
    end

    note("INSERT refused as FULL where the level owns no segment");
    if (HashedLevels != 0) begin
      empty_level(Levels - 1);
      range_set(Levels - 1, 0, 0, refused);
      route_insert(deep, KeyWidth, 16'hFFFF, result);
      route_insert(random_key(), KeyWidth, 16'hFFFF, result);
      route_find(deep, KeyWidth, result);
      range_set(Levels - 1, model.range_first(Levels - 1), 1, refused);
      route_insert(deep, KeyWidth, 16'hFFFE, result);
    end

    note("next hop 0, and replaces with the same next hop under full load");
    route_insert(deep, chain_length(1), 0, result);
    route_insert(random_key(), 0, 0, result);
    route_lookup(deep, result);
    route_lookup(~deep, result);
    lkp_mode = LkpFull;
    focus(deep, chain_length(1));
    route_insert(deep, chain_length(1), 0, result);
    route_insert(random_key(), 0, 0, result);
    route_insert(deep, chain_length(1), 16'h0055, result);
    route_insert(deep, chain_length(1), 16'h0055, result);
    wait_lookups_done();
    focus_on = 1'b0;

    note("CLEAR");
    read_counts();
    table_clear();
    read_counts();
    route_lookup(deep, result);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'h1F);
    apb_write(RegIntEnable, 32'h00);
    load_routes(40);
    finish_checks();
  endtask

  // Range write with its setup pinned, and the refusal it must get
  task automatic range_write_at(int unsigned level, int unsigned first, int unsigned count,
                                longint setup_at, bit refusal);
    bit refused;
    apb_write_status(12'(RegRange + 4 * level), {19'd0, 5'(count), 3'd0, 5'(first)}, refused,
                     setup_at);
    if (refused != refusal) begin
      fail($sformatf("RANGE_%0d write in cycle %0d %s", level, setup_at + 1,
                     refused ? "refused" : "taken"));
    end
  endtask

  // CMD and RANGE refusals other than the range rules of the review
  task automatic test_refusals();
    ref_result_t result;
    logic [31:0] value;
    bit refused;
    longint done;
    load_routes(30);

    note("length above the key width, for each route command");
    for (int unsigned i = 0; i < 3 && i < known_key.size(); i++) begin
      for (int unsigned op = OpInsert; op <= OpFind; op++) begin
        cmd_send(op, known_key[i], KeyWidth + 1, 16'h1234, refused);
        cmd_send(op, known_key[i], 127, 16'h1234, refused);
        apb_write(RegLength, KeyWidth + 1 + $urandom_range(126 - KeyWidth));
        apb_write_status(RegCmd, op, refused);
      end
    end
    note("LOOKUP and CLEAR ignore the length");
    apb_write(RegLength, 127);
    apb_write_status(RegCmd, OpLookup, refused);
    wait_command_done();
    apb_read(RegResult, value);

    note("reserved codes");
    for (int unsigned round = 0; round < 4; round++) begin
      apb_write_status(RegCmd, {$urandom_range(32'h1FFF_FFFF), 3'(6 + round % 2)}, refused);
    end
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'h1F);

    note("commands and range writes while busy, at UPDATE_WAIT 255 under full load");
    apb_write(RegUpdateWait, 255);
    lkp_mode = LkpFull;
    wait_cycles(4);
    cmd_send(OpInsert, random_key(), KeyWidth, 16'h5555, refused);
    for (int unsigned op = OpNone; op <= 7; op++) begin
      apb_write_status(RegCmd, op, refused);
      apb_read(RegStatus, value);
    end
    if (HashedLevels != 0) begin
      int unsigned level = DirectLevels + $urandom_range(HashedLevels - 1);
      range_set(level, model.range_first(level), model.range_count(level), refused);
    end
    apb_write(RegKeyLo, $urandom);
    apb_write(RegNextHop, $urandom);
    apb_write(RegUpdateWait, 3);
    wait_done_known();
    done = cmd_done;
    note($sformatf("command from cycle %0d completes in cycle %0d", cmd_access, done));
    apb_write_status(RegCmd, OpFind, refused, done - 2);
    if (!refused) fail("a command in the last busy cycle was taken");
    wait_command_done();
    apb_read(RegResult, value);

    note("a command in the first free cycle after another");
    cmd_send(OpFind, random_key(), KeyWidth, 0, refused);
    wait_done_known();
    done = cmd_done;
    apb_write_status(RegCmd, OpLookup, refused, done - 1);
    wait_command_done();
    apb_read(RegResult, value);

    note("range writes in the last busy cycle and in the completion cycle");
    if (HashedLevels != 0) begin
      int unsigned level = Levels - 1;
      empty_level(level);
      cmd_send(OpFind, random_key(), KeyWidth, 0, refused);
      wait_done_known();
      done = cmd_done;
      range_write_at(level, model.range_first(level), model.range_count(level), done - 2, 1'b1);
      cmd_send(OpFind, random_key(), KeyWidth, 0, refused);
      wait_done_known();
      done = cmd_done;
      range_write_at(level, model.range_first(level), model.range_count(level), done - 1, 1'b0);
    end

    note("range writes while busy with a CLEAR");
    apb_write_status(RegCmd, OpClear, refused);
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      range_set(j, model.range_first(j), model.range_count(j), refused);
    end
    apb_write_status(RegCmd, OpFind, refused);
    wait_command_done();
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      range_set(j, model.range_first(j), model.range_count(j), refused);
    end
    apb_write(RegUpdateWait, UpdateWaitReset);
    apb_read(RegIntStatus, value);
    load_routes(20);
    finish_checks();
  endtask

  // Counter and W1C writes pinned around their events
  task automatic test_races();
    ref_result_t result;
    logic [31:0] value;
    bit refused;
    longint seen;
    longint done;
    ref_key_t hit_key = family_key(11);
    apb_write(RegIntEnable, 32'h1F);
    route_insert(hit_key, chain_length(1), 16'h7777, result);

    note("lookup counters written at -2 to +2 cycles from the increment");
    for (int unsigned kind = 0; kind < 3; kind++) begin
      if (kind == 2) route_insert(0, 0, 16'h0D0D, result);
      for (int offset = -2; offset <= 2; offset++) begin
        for (int unsigned which = 0; which < 2; which++) begin
          int unsigned counter = (kind == 0) ? CntHits : (kind == 1) ? CntMisses : CntDefaults;
          int unsigned written = (which == 0) ? counter : CntLookups;
          ref_key_t key = (kind == 0) ? vary_below(hit_key, chain_length(1)) :
              (hit_key ^ (ref_key_t'(1) << (KeyWidth - 1)));
          seen = accepted_total;
          lkp_queue.push_back(key);
          while (accepted_total == seen) @(negedge clk);
          apb_write(12'(RegCounters + 4 * written), $urandom, last_accept + longint'(Latency) + longint'(offset) - 1);
          apb_read(12'(RegCounters + 4 * written), value);
          apb_read(12'(RegCounters + 4 * counter), value);
        end
      end
    end
    route_delete(0, 0, result);

    note("FULLS, NOT_FOUNDS and INT_STATUS written around the completion");
    if (HashedLevels != 0 && model.nodes(Levels - 1) == 0) range_set(Levels - 1, 0, 0, refused);
    for (int offset = -2; offset <= 1; offset++) begin
      for (int unsigned kind = 0; kind < 3; kind++) begin
        if (kind == 0 && HashedLevels != 0) begin
          cmd_send(OpInsert, random_key(), KeyWidth, 16'h9999, refused);
        end else if (kind == 1) begin
          cmd_send(OpDelete, random_key(), KeyWidth, 0, refused);
        end else begin
          cmd_send(OpFind, random_key(), KeyWidth, 0, refused);
        end
        wait_done_known();
        done = cmd_done;
        if (kind == 0) apb_write(RegCounters + 4 * CntFulls, $urandom, done + offset - 1);
        else apb_write(RegCounters + 4 * CntNotFounds, $urandom, done + offset - 1);
        apb_read(RegCounters + 4 * ((kind == 0) ? CntFulls : CntNotFounds), value);
        cmd_send(OpFind, random_key(), KeyWidth, 0, refused);
        wait_done_known();
        done = cmd_done;
        apb_write(RegIntStatus, 32'h1F, done + offset - 1);
        apb_read(RegIntStatus, value);
        apb_write(RegIntStatus, 32'h1F);
      end
    end

    note("BUBBLES written in the bubble cycle and after it");
    apb_write(RegUpdateWait, 0);
    lkp_mode = LkpFull;
    wait_cycles(3);
    for (int offset = 0; offset <= 2; offset++) begin
      apb_write_status(RegCmd, OpFind, refused);
      apb_write(RegCounters + 4 * CntBubbles, $urandom, cmd_access + 1 + offset);
      apb_read(RegCounters + 4 * CntBubbles, value);
      wait_command_done();
    end
    for (int offset = -1; offset <= 1; offset++) begin
      cmd_send(OpInsert, vary_below(hit_key, chain_length(2)), chain_length(2), $urandom, refused);
      while (!(op_is_write && op_pending) && cmd_active) @(negedge clk);
      apb_write(RegCounters + 4 * CntBubbles, $urandom, op_from + 1 + offset);
      apb_read(RegCounters + 4 * CntBubbles, value);
      wait_command_done();
    end
    lkp_mode = LkpOff;
    apb_write(RegUpdateWait, UpdateWaitReset);
    apb_write(RegIntEnable, 0);
    finish_checks();
  endtask

  `TCMS_LPM_TEST("lpm_smoke", test_smoke())
  `TCMS_LPM_TEST("lpm_registers", test_registers())
  `TCMS_LPM_TEST("lpm_commands", test_commands())
  `TCMS_LPM_TEST("lpm_refusals", test_refusals())
  `TCMS_LPM_TEST("lpm_races", test_races())

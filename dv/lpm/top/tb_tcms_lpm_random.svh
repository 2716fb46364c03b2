// Random route sets and command streams under traffic

  // A known route, or a fresh one when none is known
  function automatic void pick_known(output ref_key_t key, output int unsigned length);
    int unsigned index;
    if (known_key.size() == 0) begin
      realistic_route(key, length);
      return;
    end
    index = $urandom_range(known_key.size() - 1);
    key = vary_below(known_key[index], known_length[index]);
    length = known_length[index];
  endfunction

  // A range for a hashed level: often legal, sometimes not
  task automatic random_range_write();
    bit refused;
    int unsigned level;
    int unsigned first;
    int unsigned count;
    int unsigned counts[6] = '{0, 1, 2, 4, 8, 16};
    if (HashedLevels == 0) return;
    level = DirectLevels + $urandom_range(HashedLevels - 1);
    if ($urandom_range(3) == 0) begin
      first = $urandom_range(31);
      count = $urandom_range(31);
    end else begin
      count = counts[$urandom_range(5)];
      if (count > Segments) count = Segments;
      first = $urandom_range(Segments - count);
    end
    range_set(level, first, count, refused);
  endtask

  // Commands back to back, each taken in the completion cycle of the one before
  task automatic command_chain(int unsigned count);
    ref_key_t key;
    int unsigned length;
    int unsigned op;
    bit refused;
    logic [31:0] value;
    longint done;
    wait_command_done();
    for (int unsigned i = 0; i < count; i++) begin
      op = $urandom_range(OpLookup, OpInsert);
      if (op == OpInsert && $urandom_range(1)) realistic_route(key, length);
      else pick_known(key, length);
      set_operands(key, length, $urandom_range(16'hFFFF), 1'b1, op == OpInsert);
      wait_done_known();
      done = cmd_done;
      focus(key, length);
      if (cmd_active && cycle <= done - 1) apb_write_status(RegCmd, op, refused, done - 1);
      else apb_write_status(RegCmd, op, refused);
      if (refused) fail("a command in the completion cycle of the one before was refused");
      if (op == OpInsert && cmd_result.code == REF_ADDED) remember_route(key, length);
    end
    wait_command_done();
    apb_read(RegResult, value);
  endtask

  // One random action of the command stream
  task automatic random_action(int unsigned wait_max);
    ref_key_t key;
    int unsigned length;
    ref_result_t result;
    logic [31:0] value;
    bit refused;
    int unsigned draw = $urandom_range(999);
    if (draw < 300) begin
      realistic_route(key, length);
      focus(key, length);
      route_insert(key, length, $urandom_range(16'hFFFF), result);
    end else if (draw < 380) begin
      pick_known(key, length);
      focus(key, length);
      route_insert(key, length, $urandom_range(16'hFFFF), result);
    end else if (draw < 520) begin
      pick_known(key, length);
      focus(key, length);
      route_delete(key, length, result);
    end else if (draw < 550) begin
      realistic_route(key, length);
      route_delete(key, length, result);
    end else if (draw < 640) begin
      if ($urandom_range(1)) pick_known(key, length);
      else realistic_route(key, length);
      route_find(key, length, result);
    end else if (draw < 700) begin
      pick_known(key, length);
      route_lookup(key_near(key, length), result);
    end else if (draw < 720) begin
      focus(0, 0);
      if ($urandom_range(1)) route_insert(random_key(), 0, $urandom_range(16'hFFFF), result);
      else route_delete(random_key(), 0, result);
    end else if (draw < 740) begin
      pick_known(key, length);
      length = $urandom_range(1) ? KeyWidth : $urandom_range(4, 1);
      focus(key, length);
      route_insert(key, length, $urandom_range(16'hFFFF), result);
    end else if (draw < 790) begin
      random_range_write();
    end else if (draw < 795) begin
      focus_on = 1'b0;
      table_clear();
      load_routes(20, $urandom_range(1));
    end else if (draw < 835) begin
      apb_write(RegUpdateWait, ($urandom_range(9) == 0) ? 255 : $urandom_range(wait_max));
    end else if (draw < 875) begin
      case ($urandom_range(3))
        0: apb_write(12'(RegCounters + 4 * $urandom_range(CounterCount - 1)), $urandom);
        1: apb_write(RegIntStatus, $urandom);
        2: apb_write(RegIntEnable, $urandom);
        default: apb_read(12'(RegCounters + 4 * $urandom_range(CounterCount - 1)), value);
      endcase
    end else if (draw < 915) begin
      // A second command while the first is busy, or a bad code or length
      pick_known(key, length);
      cmd_send(OpFind, key, length, 0, refused);
      case ($urandom_range(2))
        0: apb_write_status(RegCmd, $urandom_range(OpClear, OpInsert), refused);
        1: apb_write_status(RegCmd, $urandom_range(7, 6), refused);
        default: begin
          wait_command_done();
          cmd_send(OpInsert, key, KeyWidth + 1 + $urandom_range(126 - KeyWidth), 0, refused);
        end
      endcase
      wait_command_done();
    end else if (draw < 940) begin
      pick_known(key, length);
      focus(key, length);
      cmd_send($urandom_range(OpFind, OpInsert), key, length, $urandom_range(16'hFFFF), refused);
      cmd_poll_done();
      apb_read(RegResult, value);
    end else if (draw < 970) begin
      command_chain($urandom_range(5, 2));
    end else begin
      read_counts();
    end
  endtask

  // Route set and command stream with the port at full rate or with gaps
  task automatic test_random(lkp_mode_e mode, int unsigned dense);
    int unsigned commands = 400;
    int unsigned initial_routes = 200;
    int unsigned wait_max = 20;
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("routes=%d", initial_routes));
    void'($value$plusargs("wait_max=%d", wait_max));
    if (dense != 0) begin
      nest_percent = 55;
      sibling_percent = 35;
    end
    focus_percent = 30;
    apb_write(RegUpdateWait, $urandom_range(wait_max));
    lkp_mode = mode;
    note($sformatf("loading %0d routes, then %0d commands, lookups %s", initial_routes, commands,
                   mode == LkpFull ? "at full rate" : "with gaps"));
    load_routes(initial_routes);
    for (int unsigned i = 0; i < commands; i++) begin
      random_action(wait_max);
      if (i % 100 == 99) begin
        note($sformatf("%0d commands, %0d routes stored, %0d lookups checked", i + 1,
                       model.routes(), responses_total));
      end
    end
    focus_on = 1'b0;
    finish_checks();
  endtask

  `TCMS_LPM_TEST("lpm_random_full", test_random(LkpFull, 0))
  `TCMS_LPM_TEST("lpm_random_gaps", test_random(LkpGaps, 0))
  `TCMS_LPM_TEST("lpm_random_dense", test_random(LkpGaps, 1))

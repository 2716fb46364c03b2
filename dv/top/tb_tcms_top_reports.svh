// Report, filter and epoch configuration tests

  localparam int unsigned RepFilterKeys = 64;
  localparam int unsigned RepHotKeys = 6;
  localparam logic [31:0] RepStatusApplyMask = 32'(1 << StatusApplyPending);

  // Read STATUS and print it
  task automatic rep_status(output logic [31:0] status, input string label);
    apb_read(RegStatus, status);
    note($sformatf("STATUS 0x%02h %s", status[7:0], label));
    if (status[31:8] != '0) fail($sformatf("STATUS bits [31:8] set: 0x%08h", status));
  endtask

  // Compare STATUS.APPLY_PENDING with the model
  task automatic rep_expect_apply_pending(string label);
    expect_reg(RegStatus, model.apply_armed ? RepStatusApplyMask : 32'h0,
               $sformatf("STATUS.APPLY_PENDING %s", label), RepStatusApplyMask);
  endtask

  // Raw key that equals the base after the mask, with noise where the mask is clear
  function automatic logic [127:0] rep_alias(logic [127:0] base, logic [127:0] mask);
    return base ^ (rng.key() & ~mask);
  endfunction

  function automatic bit rep_in_queue(const ref logic [127:0] keys[$], input logic [127:0] key);
    foreach (keys[i]) begin
      if (keys[i] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Swap with updates streaming in, after a number of further acceptances
  task automatic rep_swap_midstream(int unsigned after);
    wait_accepted(accepted_total + after);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    wait_drain();
  endtask

  // Wait for the drain that runs now, as seen at the ports
  task automatic rep_wait_drain_end(int unsigned drains_before);
    longint unsigned limit;
    limit = now() + 600000;
    while (drains_done == drains_before) begin
      @(posedge clk);
      if (now() > limit) begin
        fail("drain did not end");
        break;
      end
    end
    after_monitor();
  endtask

  // ------------------------------------------------------------------
  // Threshold crossings
  // ------------------------------------------------------------------

  // Pairs of one masked key in one cycle, crossing by lane 0 or lane 1
  task automatic test_rep_threshold_exact();
    top_cfg_t cfg;
    logic [127:0] keys[RepHotKeys];
    logic [127:0] key;
    cfg = random_cfg(7, 1'b0);
    cfg.key_mask[63:32] = 32'h0;
    cfg.key_mask[127:120] = 8'h0F;
    start(cfg, 1'b0);
    foreach (keys[k]) keys[k] = rng.key();
    set_gaps(0, 0);

    // Odd threshold: lane 0 reaches it, lane 1 of the same key must not report
    note("threshold 7, both lanes carry one masked key in every cycle");
    for (int unsigned k = 0; k < RepHotKeys; k++) begin
      for (int unsigned n = 0; n < 6; n++) begin
        push(0, rep_alias(keys[k], cfg.key_mask), 16'(rng.next()));
        push(1, rep_alias(keys[k], cfg.key_mask), 16'(rng.next()));
      end
    end
    set_ctrl(1'b1);
    settle();
    check_counters();

    // Even threshold at the next marker: lane 1 reaches it
    note("threshold 8 from the next marker");
    cfg.threshold = 8;
    write_cfg(cfg);
    rep_expect_apply_pending("with the block enabled");
    swap_and_drain();
    set_ctrl(1'b0);
    for (int unsigned k = 0; k < RepHotKeys; k++) begin
      for (int unsigned n = 0; n < 6; n++) begin
        push(0, rep_alias(keys[k], cfg.key_mask), 16'h1);
        push(1, rep_alias(keys[k], cfg.key_mask), 16'h1);
      end
    end
    set_ctrl(1'b1);
    settle();
    check_counters();

    // Byte mode, landing exactly on the threshold by either lane
    note("byte mode, threshold 1000 landed on exactly");
    cfg.byte_mode = 1'b1;
    cfg.threshold = 1000;
    write_cfg(cfg);
    swap_and_drain();
    set_ctrl(1'b0);
    for (int unsigned k = 0; k < RepHotKeys; k++) begin
      key = keys[k] ^ 128'(k + 1);
      case (k % 3)
        0: begin
          push(0, rep_alias(key, cfg.key_mask), 16'd1000);
          push(1, rep_alias(key, cfg.key_mask), 16'd0);
        end
        1: begin
          push(0, rep_alias(key, cfg.key_mask), 16'd999);
          push(1, rep_alias(key, cfg.key_mask), 16'd1);
        end
        default: begin
          push(0, rep_alias(key, cfg.key_mask), 16'd998);
          push(1, rep_alias(key, cfg.key_mask), 16'd1);
          push(0, rep_alias(key, cfg.key_mask), 16'd0);
          push(1, rep_alias(key, cfg.key_mask), 16'd1);
        end
      endcase
      push(0, rep_alias(key, cfg.key_mask), 16'd5);
      push(1, rep_alias(key, cfg.key_mask), 16'd5);
    end

    // Folded runs of one key across the threshold
    for (int unsigned n = 0; n < 400; n++) begin
      push(0, rep_alias(keys[0], cfg.key_mask), 16'(rng.below(7)));
      push(1, rep_alias(keys[0], cfg.key_mask), 16'(rng.below(7)));
    end
    set_ctrl(1'b1);
    settle();
    check_counters();

    // Threshold 0 turns reporting off
    note("threshold 0");
    cfg.threshold = 0;
    write_cfg(cfg);
    swap_and_drain();
    apb_write(RegReports, 0);
    for (int unsigned n = 0; n < 600; n++) begin
      push(n % Lanes, rep_alias(keys[rng.below(RepHotKeys)], cfg.key_mask), 16'(rng.next()));
    end
    settle();
    check_counters();
    expect_reg(RegReports, 0, "REPORTS with THRESHOLD 0");
  endtask

  // Thresholds at the top of the counter range
  task automatic test_rep_threshold_limits();
    top_cfg_t cfg;
    logic [127:0] big;
    logic [127:0] small_key;
    int unsigned count;
    cfg = random_cfg(32'hFFFF_FFFF, 1'b1);
    start(cfg);
    big = rng.key();
    small_key = rng.key();
    set_gaps(0, 0);

    // 65,537 updates of 65,535 land exactly on 2^32-1
    note("threshold 2^32-1 landed on exactly by 65537 updates of 65535");
    for (int unsigned n = 0; n < 65537; n++) begin
      push(n % Lanes, big, 16'hFFFF);
    end
    for (int unsigned n = 0; n < 40; n++) begin
      push(n % Lanes, (n % 4 == 0) ? small_key : big, 16'hFFFF);
    end
    settle();
    check_counters();
    if (model.total_reports != 1) begin
      fail($sformatf("model made %0d reports, expected one", model.total_reports));
    end

    // Unsigned compare above 2^31
    note("threshold 0x80000001");
    cfg.threshold = 32'h8000_0001;
    write_cfg(cfg);
    swap_and_drain();
    count = 33400;
    for (int unsigned n = 0; n < count; n++) begin
      push(n % Lanes, (n % 64 == 1) ? small_key ^ 128'(n) : big, 16'hFFFF);
    end
    settle();
    check_counters();

    // 2^32-2 reached only by a saturating step
    note("threshold 0xFFFFFFFE reached by saturation");
    cfg.threshold = 32'hFFFF_FFFE;
    write_cfg(cfg);
    swap_and_drain();
    push(0, big, 16'd3);
    for (int unsigned n = 0; n < 65537; n++) begin
      push(n % Lanes, big, 16'hFFFF);
    end
    settle();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Filter
  // ------------------------------------------------------------------

  task automatic test_rep_filter_boundary();
    top_cfg_t cfg;
    logic [127:0] keys[$];
    logic [127:0] order[$];
    logic [127:0] evicted[$];
    logic [127:0] pick[2];
    logic [127:0] fresh;
    int unsigned draw;
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    apb_write(RegIntEnable, 32'(1 << IntFilterEvict));
    for (int unsigned k = 0; k < 70; k++) keys.push_back(rng.key());
    set_gaps(0, 0);

    // Exactly 64 keys fill the filter without an eviction
    note("64 keys");
    for (int unsigned k = 0; k < RepFilterKeys; k++) push(0, keys[k], 16'h1);
    settle();
    check_counters();
    expect_reg(RegFilterEvictions, 0, "FILTER_EVICTIONS with 64 keys");
    if (irq !== 1'b0) fail("irq_o high with 64 keys in the filter");
    for (int unsigned k = 0; k < RepFilterKeys; k++) push(k % Lanes, keys[k], 16'h1);
    settle();
    check_counters();

    // The 65th replaces the oldest, which reports again, the second oldest does not
    note("65th key");
    push(0, keys[64], 16'h1);
    push(0, keys[1], 16'h1);
    push(0, keys[0], 16'h1);
    push(0, keys[1], 16'h1);
    settle();
    check_counters();
    if (irq !== 1'b1) fail("irq_o low after a filter eviction");

    // Lanes in one cycle that evict and hit the same entries
    note("evictions and hits across the lanes in one cycle");
    order = model.filter_order;
    set_ctrl(1'b0);
    for (int unsigned n = 0; n < 200; n++) begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        draw = rng.below(4);
        if (draw == 0 || (draw == 1 && evicted.size() == 0)) begin
          fresh = rng.key();
          pick[l] = fresh;
        end else if (draw == 1) begin
          pick[l] = evicted[$];
        end else if (draw == 2) begin
          pick[l] = order[0];
        end else begin
          pick[l] = order[$];
        end

        // Plan the filter as the model will see it
        if (!rep_in_queue(order, pick[l])) begin
          order.push_back(pick[l]);
          if (order.size() > RepFilterKeys) evicted.push_back(order.pop_front());
        end
        push(l, pick[l], 16'h1);
      end
    end
    set_ctrl(1'b1);
    settle();
    check_counters();

    // The swap empties the filter
    note("filter after a swap");
    apb_write(RegIntStatus, 32'h1F);
    swap_and_drain();
    apb_write(RegIntStatus, 32'h1F);
    apb_write(RegFilterEvictions, 0);
    for (int unsigned k = 0; k < RepFilterKeys; k++) push(k % Lanes, keys[(k+6)%70], 16'h1);
    settle();
    check_counters();
    expect_reg(RegFilterEvictions, 0, "FILTER_EVICTIONS for 64 keys after a swap");
    expect_reg(RegIntStatus, 0, "INT_STATUS.FILTER_EVICT for 64 keys after a swap",
               32'(1 << IntFilterEvict));
    for (int unsigned k = 0; k < 8; k++) push(k % Lanes, keys[(k+70-0)%70], 16'h1);
    settle();
    check_counters();

    // Hot keys at full rate across two markers, reported once in every epoch
    note("hot keys across markers");
    set_gaps(30, 30);
    calibrate_cmd_delay();
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned n = 0; n < 3000; n++) begin
        push(n % Lanes, (n % 5 == 0) ? rng.key() : keys[rng.below(RepHotKeys)], 16'h1);
      end
      rep_swap_midstream(1500);
    end
    settle();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Epoch configuration
  // ------------------------------------------------------------------

  task automatic rep_traffic(int unsigned count, int unsigned salt);
    for (int unsigned n = 0; n < count; n++) begin
      push(n % Lanes, random_key_from(60, salt), 16'(1 + rng.below(9)));
    end
  endtask

  // CMD.APPLY at once only while disabled, idle and with an empty active copy
  task automatic test_rep_apply_rules();
    top_cfg_t cfg_a;
    top_cfg_t cfg_b;
    logic [31:0] status;

    // Written during the clear after reset: waits for a marker
    note("CMD.APPLY during the clear");
    check_first_cycle = 1'b1;
    apply_reset();
    cfg_a = random_cfg(3, 1'b1);
    write_cfg(cfg_a);
    rep_status(status, "after CMD.APPLY during the clear");
    if (!status[StatusClearing]) begin
      fail("clear ended before CMD.APPLY; the test needs the clear to be running");
    end
    wait_clear();
    rep_expect_apply_pending("after the clear");
    set_ctrl(1'b1);
    rep_traffic(500, 31);
    settle();
    check_counters();
    swap_and_drain();
    if (model.cfg !== cfg_a) fail("model did not take the set at the marker");
    rep_traffic(500, 32);
    settle();
    swap_and_drain();

    // Enabled, idle and empty: waits for a marker
    note("CMD.APPLY while enabled with an empty active copy");
    cfg_b = random_cfg(4, 1'b0);
    cfg_b.key_mask[95:64] = 32'hFF00_FF00;
    write_cfg(cfg_b);
    rep_expect_apply_pending("while enabled and empty");
    rep_traffic(500, 33);
    settle();
    check_counters();
    swap_and_drain();
    rep_expect_apply_pending("after the marker");

    // Disabled while a swap is in progress: waits for a marker
    note("CMD.APPLY while disabled during a drain");
    rep_traffic(500, 34);
    settle();
    u_mem.set_latency(60, 120);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    set_ctrl(1'b0);
    cfg_a = random_cfg(5, 1'b1);
    write_cfg(cfg_a);
    rep_status(status, "after CMD.APPLY during a drain");
    if (!status[StatusSwapBusy]) fail("drain ended before CMD.APPLY; the test needs it running");
    rep_expect_apply_pending("during a drain");
    wait_drain();
    u_mem.set_latency(1, 40);
    rep_expect_apply_pending("after the drain");
    set_ctrl(1'b1);
    rep_traffic(500, 35);
    settle();
    check_counters();
    swap_and_drain();

    // Later writes before the marker belong to the set it takes
    note("pending writes after CMD.APPLY");
    cfg_b = random_cfg(2, 1'b0);
    write_cfg(cfg_b);
    apb_write(RegThreshold, 6);
    apb_write(RegSeed0 + 12'(4 * (NumRows - 1)), 32'h0BAD_5EED);
    apb_write(RegKeyMask0, 32'hFFFF_0000);
    rep_traffic(400, 36);
    settle();
    swap_and_drain();
    rep_traffic(400, 37);
    settle();
    check_counters();
    swap_and_drain();

    // Applied at once while disabled; later writes without CMD.APPLY wait
    note("CMD.APPLY at once, then writes without it");
    set_ctrl(1'b0);
    cfg_a = random_cfg(3, 1'b1);
    write_cfg(cfg_a);
    if (model.apply_armed) fail("model did not apply at once while disabled and empty");
    rep_expect_apply_pending("after CMD.APPLY at once");
    apb_write(RegThreshold, 1);
    apb_write(RegMode, 0);
    apb_write(RegSeed0, 32'h1234_5678);
    set_ctrl(1'b1);
    rep_traffic(500, 38);
    settle();
    check_counters();
    swap_and_drain();
    rep_traffic(300, 39);
    settle();
    check_counters();
  endtask

  // Armed while not idle, then CMD.APPLY again once the conditions hold
  task automatic test_rep_apply_rearm();
    top_cfg_t cfg_a;
    top_cfg_t cfg_b;
    cfg_a = random_cfg(3, 1'b0);
    start(cfg_a);
    rep_traffic(400, 41);
    settle();
    u_mem.set_latency(60, 120);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    set_ctrl(1'b0);
    cfg_b = random_cfg(4, 1'b1);
    write_cfg(cfg_b);
    rep_expect_apply_pending("during a drain");
    wait_drain();
    u_mem.set_latency(1, 40);
    rep_expect_apply_pending("after the drain");
    note("CMD.APPLY again while disabled, idle and empty");
    apb_write(RegCmd, 32'(1 << CmdApply));
    if (model.apply_armed) fail("model kept the set armed");
    rep_expect_apply_pending("after CMD.APPLY at once");
    set_ctrl(1'b1);
    rep_traffic(500, 42);
    settle();
    check_counters();

    // Nothing is armed now, so a write without CMD.APPLY waits past the marker
    note("THRESHOLD written without CMD.APPLY, then a swap");
    apb_write(RegThreshold, 1);
    swap_and_drain();
    rep_traffic(500, 49);
    settle();
    check_counters();
  endtask

  // CMD.APPLY while a swap is held belongs to the held swap's marker
  task automatic test_rep_apply_held();
    top_cfg_t cfg_a;
    top_cfg_t cfg_b;
    logic [31:0] status;
    cfg_a = random_cfg(3, 1'b0);
    start(cfg_a);
    rep_traffic(600, 46);
    settle();
    u_mem.set_latency(60, 120);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    rep_traffic(300, 47);
    settle();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    rep_status(status, "after a request during the drain");
    if (!status[StatusHeld]) fail("STATUS.HELD not set by a request during the drain");
    cfg_b = random_cfg(5, 1'b1);
    cfg_b.key_mask[31:0] = 32'h00FF_FFFF;
    write_cfg(cfg_b);
    rep_expect_apply_pending("while a swap is held");
    wait_drain();
    u_mem.set_latency(1, 40);
    rep_expect_apply_pending("after the held swap started");
    if (model.cfg !== cfg_b) fail("model did not take the set at the held marker");
    rep_traffic(600, 48);
    settle();
    check_counters();
    swap_and_drain();
  endtask

  // Updates offered at a disabled intake do not stop CMD.APPLY at once
  task automatic test_rep_apply_offered();
    top_cfg_t cfg_a;
    top_cfg_t cfg_b;
    cfg_a = random_cfg(3, 1'b0);
    start(cfg_a, 1'b0);
    set_gaps(0, 0);
    rep_traffic(300, 50);
    cycles(40);
    note("CMD.APPLY while disabled with updates offered");
    cfg_b = random_cfg(4, 1'b1);
    write_cfg(cfg_b);
    if (model.apply_armed) fail("model did not apply at once");
    rep_expect_apply_pending("with updates offered at a disabled intake");
    set_ctrl(1'b1);
    settle();
    check_counters();
  endtask

  // Reports of the old epoch still held when CMD.APPLY is written
  task automatic test_rep_apply_reports_held();
    top_cfg_t cfg_a;
    top_cfg_t cfg_b;
    logic [31:0] status;
    cfg_a = random_cfg(1, 1'b0);
    start(cfg_a);
    u_mem.set_latency(1, 10);
    u_mem.set_stalls(0, 0, 0);
    u_sink.hold = 1'b1;
    for (int unsigned k = 0; k < 4; k++) push(0, rng.key(), 16'h1);
    wait_lanes_empty();
    cycles(50);
    swap_and_drain();
    set_ctrl(1'b0);
    rep_status(status, "disabled, swap over, reports of the old epoch held");
    note("CMD.APPLY with reports held");
    cfg_b = random_cfg(5, 1'b1);
    write_cfg(cfg_b);
    rep_expect_apply_pending("with reports of the old epoch held");
    u_sink.hold = 1'b0;
    set_ctrl(1'b1);
    rep_traffic(400, 51);
    settle();
    check_counters();
  endtask

  // CMD.APPLY while disabled in the cycle of the last write response, or a given number later
  task automatic test_rep_apply_drain_end();
    top_cfg_t cfg;
    longint unsigned first_burst;
    int unsigned offset;
    if (!$value$plusargs("apply_offset=%d", offset)) offset = 0;
    cfg = random_cfg(3, 1'b0);
    start(cfg);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      rep_traffic(400, 52 + pass);
      settle();
      first_burst = u_mem.aw_count;
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      set_ctrl(1'b0);
      cfg = random_cfg(4 + pass, pass[0]);
      write_cfg(cfg, 1'b0);
      note($sformatf("CMD.APPLY %0d cycles after the last write response", offset));
      write_at_drain_end(first_burst, RegCmd, 32'(1 << CmdApply), "CMD.APPLY", offset);
      wait_drain();
      rep_expect_apply_pending($sformatf("after CMD.APPLY %0d cycles after the drain end", offset));
      set_ctrl(1'b1);
      rep_traffic(400, 54 + pass);
      settle();
      check_counters();
      swap_and_drain();
    end
  endtask

  // Reduced case: armed during the clear, CMD.APPLY again after it
  task automatic test_rep_apply_rearm_clear();
    top_cfg_t cfg;
    apply_reset();
    apb_write(RegThreshold, 5);
    apb_write(RegCmd, 32'(1 << CmdApply));
    wait_clear();
    rep_expect_apply_pending("after CMD.APPLY during the clear");
    apb_write(RegCmd, 32'(1 << CmdApply));
    rep_expect_apply_pending("after CMD.APPLY while disabled, idle and empty");
    apb_write(RegThreshold, 1);
    set_ctrl(1'b1);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    for (int unsigned n = 0; n < 8; n++) push(0, flow_key(n % 2, 61), 16'h1);
    settle();
    wait_drain();
    check_counters();
  endtask

  // An epoch that counted only weight-0 updates
  task automatic test_rep_apply_weight_zero();
    top_cfg_t cfg_a;
    top_cfg_t cfg_b;
    cfg_a = random_cfg(3, 1'b1);
    start(cfg_a);
    for (int unsigned n = 0; n < 20; n++) push(n % Lanes, rng.key(), 16'h0);
    settle();
    set_ctrl(1'b0);
    note("CMD.APPLY while disabled after weight-0 updates only");
    cfg_b = random_cfg(5, 1'b0);
    write_cfg(cfg_b);
    rep_expect_apply_pending("after weight-0 updates");
    set_ctrl(1'b1);
    rep_traffic(500, 43);
    settle();
    check_counters();
  endtask

  // Every combination of cleared and set mask words, each changed at a marker under traffic
  task automatic test_rep_mask_words();
    top_cfg_t cfg;
    logic [127:0] hot[RepHotKeys];
    logic [127:0] key;
    int unsigned combos;
    if (!$value$plusargs("combos=%d", combos)) combos = 16;
    cfg = random_cfg(3, 1'b0);
    start(cfg);
    calibrate_cmd_delay();
    u_mem.set_latency(1, 8);
    u_mem.set_stalls(0, 0, 0);
    foreach (hot[k]) hot[k] = rng.key();
    set_gaps(30, 30);
    for (int unsigned combo = 0; combo < combos; combo++) begin
      for (int unsigned n = 0; n < 4; n++) begin
        if (combo[n]) begin
          cfg.key_mask[32*n+:32] = '1;
        end else begin
          cfg.key_mask[32*n+:32] = (combo % 3 == 0) ? rng.next() & rng.next() : 32'h0;
        end
      end
      cfg.threshold = 2 + rng.below(3);
      cfg.byte_mode = rng.chance(30);
      note($sformatf("combination %0d: key mask %h", combo, cfg.key_mask));
      for (int unsigned n = 0; n < 1600; n++) begin
        key = hot[rng.below(RepHotKeys)];
        key[32*rng.below(4)+:32] ^= 32'(rng.below(4)) << rng.below(30);
        push(n % Lanes, rng.chance(10) ? rng.key() : key, 16'(rng.below(4)));
      end
      wait_accepted(accepted_total + 400);
      write_cfg(cfg);
      rep_swap_midstream(200);
    end
    settle();
    check_counters();
  endtask

  // Each row seed changed alone at a marker under traffic
  task automatic test_rep_seed_rows();
    top_cfg_t cfg;
    cfg = random_cfg(4, 1'b0);
    start(cfg);
    calibrate_cmd_delay();
    u_mem.set_latency(1, 8);
    u_mem.set_stalls(0, 0, 0);
    set_gaps(30, 30);
    for (int unsigned row = 0; row <= MaxRows; row++) begin
      if (row < MaxRows) begin
        note($sformatf("SEED%0d alone", row));
        apb_write(RegSeed0 + 12'(4 * row), rng.next());
      end else begin
        note("every seed 0xFFFFFFFF");
        for (int unsigned n = 0; n < MaxRows; n++) apb_write(RegSeed0 + 12'(4 * n), '1);
      end
      for (int unsigned n = 0; n < 1200; n++) begin
        push(n % Lanes, random_key_from(200, 44), 16'h1);
      end
      wait_accepted(accepted_total + 300);
      apb_write(RegCmd, 32'(1 << CmdApply));
      rep_swap_midstream(200);
    end
    settle();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Swaps and the report queue
  // ------------------------------------------------------------------

  // A drain that ends while reports of its epoch wait at a held sink
  task automatic test_rep_swap_busy_reports();
    top_cfg_t cfg;
    logic [31:0] status;
    int unsigned drains_before;
    int unsigned markers_before;
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    u_mem.set_latency(1, 10);
    u_mem.set_stalls(0, 0, 0);
    apb_write(RegIntEnable, 32'h1F);
    u_sink.hold = 1'b1;
    for (int unsigned k = 0; k < 4; k++) push(0, rng.key(), 16'h1);
    wait_lanes_empty();
    cycles(50);
    rep_status(status, "with four reports held");
    drains_before = drains_done;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    rep_wait_drain_end(drains_before);
    cycles(20);
    rep_status(status, "after the drain end, reports still held");
    if (model.expected_reports.size() == 0) fail("reports left while the sink held them");
    markers_before = markers_seen;
    if (status[StatusSwapBusy]) begin
      // The marker has not passed the reporter, so the swap is still in progress
      note("swap still in progress behind the held reports; a request must be held");
      model.swap_busy = 1'b1;
      apb_write(RegCmd, 32'(1 << CmdSwap));
      rep_status(status, "after a request");
      if (!status[StatusHeld]) fail("STATUS.HELD not set by a request while SWAP_BUSY is 1");
      expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS while the marker is held back");
      cycles(200);
      expect_reg(RegEpoch, model.epoch, "EPOCH while a swap is held");
      // The held swap starts once the reports leave, with the lanes empty
      model.swap_busy = 1'b0;
      held_pending = 1'b0;
      marker_watch = 1'b1;
      marker_watch_from = now();
      u_sink.hold = 1'b0;
      wait_marker();
      wait_drain();
    end else begin
      note("swap over at the drain end; a request must start a swap");
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      expect_reg(RegHeldSwaps, 0, "HELD_SWAPS after a request with SWAP_BUSY 0");
      u_sink.hold = 1'b0;
      wait_drain();
    end
    if (markers_seen != markers_before + 1) fail("expected one more marker");
    settle();
    check_counters();
    expect_reg(RegEpoch, model.epoch, "EPOCH after the held reports");
  endtask

  // Reports of the old epoch leave before those of the new one under backpressure
  task automatic test_rep_report_backpressure();
    top_cfg_t cfg;
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    calibrate_cmd_delay();
    set_gaps(0, 0);

    // Queue full before the request, so the marker waits at the intake
    note("request while the report queue is full");
    u_sink.hold = 1'b1;
    for (int unsigned n = 0; n < 3000; n++) push(n % Lanes, rng.key(), 16'h1);
    cycles(600);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    cycles(400);
    u_sink.hold = 1'b0;
    wait_marker();
    wait_drain();
    settle();
    check_counters();

    // Sink stalls across markers with repeated keys of both epochs
    note("stalling sink across markers");
    u_sink.stall_percent = 80;
    set_gaps(30, 30);
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned n = 0; n < 4000; n++) begin
        push(n % Lanes, rng.chance(50) ? rng.key() : random_key_from(30, 45), 16'h1);
      end
      wait_accepted(accepted_total + 1500);
      u_sink.hold = 1'b1;
      cycles(100);
      apb_write(RegCmd, 32'(1 << CmdSwap));
      cycles(300);
      u_sink.hold = 1'b0;
      wait_marker();
      wait_drain();
    end
    u_sink.stall_percent = 0;
    settle();
    check_counters();
  endtask

  // Requests while a marker waits behind full queues merge into its swap
  task automatic test_rep_marker_wait_merge();
    top_cfg_t cfg;
    logic [31:0] status;
    logic [31:0] epoch_now;
    int unsigned epoch_before;
    int unsigned markers_before;
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_cmd_delay();
    calibrate_tick_delay();
    set_gaps(0, 0);
    u_sink.hold = 1'b1;
    for (int unsigned n = 0; n < 1000; n++) push(n % Lanes, rng.key(), 16'h1);
    cycles(400);
    if (lane_ready) fail("ready high with the report queue held; the queue is not full");
    epoch_before = model.epoch;
    markers_before = markers_seen;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    cycles(20);
    apb_read(RegEpoch, epoch_now);
    rep_status(status, "with the marker requested behind full queues");
    if (epoch_now == epoch_before) begin
      // The marker waits, so these requests merge and are not counted
      note("marker waits; a command and a tick must merge into its swap");
      model.swap_busy = 1'b0;
      marker_watch = 1'b1;
      marker_watch_from = now() + 1000000;
      apb_write(RegCmd, 32'(1 << CmdSwap));
      tick_pulse();
      apb_write(RegCmd, 32'(1 << CmdSwap));
      model.swap_busy = 1'b1;
      marker_watch = 1'b0;
      rep_status(status, "after merged requests");
      if (status[StatusHeld]) fail("STATUS.HELD set by a request that merges into a waiting marker");
      expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after requests merged into a waiting marker");
      expect_reg(RegEpoch, epoch_before, "EPOCH while the marker waits");
    end else begin
      note("marker already taken; a command and a tick are held");
      apb_write(RegCmd, 32'(1 << CmdSwap));
      tick_pulse();
      expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after requests during the swap");
    end
    u_sink.hold = 1'b0;
    wait_drain();
    settle();
    wait_drain();
    cycles(200);
    note($sformatf("%0d markers after the requests", markers_seen - markers_before));
    expect_reg(RegEpoch, model.epoch, "EPOCH after the swap");
    check_counters();
  endtask

  // One masked key on both lanes at full rate across markers
  task automatic test_rep_marker_same_key();
    top_cfg_t cfg;
    logic [127:0] key;
    cfg = random_cfg(1, 1'b0);
    cfg.key_mask[95:64] = 32'h0;
    start(cfg);
    calibrate_cmd_delay();
    key = rng.key();
    set_gaps(0, 0);
    for (int unsigned pass = 0; pass < 2; pass++) begin
      note($sformatf("threshold %0d, one key across markers", model.cfg.threshold));
      for (int unsigned s = 0; s < 3; s++) begin
        wait_lanes_empty();
        for (int unsigned n = 0; n < 3000; n++) begin
          push(n % Lanes, rep_alias(key, cfg.key_mask), 16'h1);
        end
        wait_accepted(accepted_total + 500 + rng.below(500));
        apb_write(RegCmd, 32'(1 << CmdSwap));
        wait_marker();
        wait_drain();
      end
      settle();
      check_counters();
      cfg.threshold = 3;
      write_cfg(cfg);
      swap_and_drain();
    end
  endtask

  // ------------------------------------------------------------------
  // Distinct keys with one index tuple
  // ------------------------------------------------------------------

  localparam int unsigned TupleBits = NumRows * IndexWidth;

  typedef logic [TupleBits-1:0] tuple_bits_t;

  function automatic tuple_bits_t rep_tuple_bits(top_cfg_t cfg, logic [127:0] key);
    tuple_t tuple;
    tuple_bits_t bits;
    tuple = key_tuple(cfg, key);
    for (int unsigned r = 0; r < NumRows; r++) bits[IndexWidth*r+:IndexWidth] = tuple[r];
    return bits;
  endfunction

  // The row indices are affine in the key bits, so key differences that leave
  // every index unchanged form a linear space. Find a basis of it by elimination.
  function automatic void rep_tuple_deltas(top_cfg_t cfg, int unsigned wanted,
                                           ref logic [127:0] deltas[$]);
    tuple_bits_t basis[$];
    logic [127:0] basis_combo[$];
    tuple_bits_t zero_bits;
    tuple_bits_t vector;
    logic [127:0] combo;
    int unsigned lead;
    zero_bits = rep_tuple_bits(cfg, '0);
    for (int unsigned j = 0; j < 128 && deltas.size() < wanted; j++) begin
      vector = rep_tuple_bits(cfg, 128'(1) << j) ^ zero_bits;
      combo = 128'(1) << j;
      foreach (basis[b]) begin
        lead = 0;
        for (int unsigned i = 0; i < TupleBits; i++) if (basis[b][i]) lead = i;
        if (vector[lead]) begin
          vector ^= basis[b];
          combo ^= basis_combo[b];
        end
      end
      if (vector == '0) begin
        deltas.push_back(combo);
      end else begin
        // Keep the basis reduced at the new vector's top bit
        lead = 0;
        for (int unsigned i = 0; i < TupleBits; i++) if (vector[i]) lead = i;
        foreach (basis[b]) begin
          if (basis[b][lead]) begin
            basis[b] ^= vector;
            basis_combo[b] ^= combo;
          end
        end
        basis.push_back(vector);
        basis_combo.push_back(combo);
      end
    end
  endfunction

  // Random keys after the aliasing keys of an epoch. The count-min bound on the
  // drained image assumes keys that do not depend on the hashes, so the
  // constructed keys must stay a small share of the keys of every epoch.
  task automatic rep_dilute();
    for (int unsigned n = 0; n < 10000; n++) push(n % Lanes, rng.key(), 16'h1);
    settle();
  endtask

  task automatic test_rep_tuple_alias();
    top_cfg_t cfg;
    logic [127:0] deltas[$];
    logic [127:0] group[$];
    logic [127:0] base;
    logic [127:0] key;
    cfg = reset_cfg();
    for (int unsigned n = 0; n < MaxRows; n++) cfg.seed[n] = rng.next();
    cfg.threshold = 1;
    start(cfg);
    rep_tuple_deltas(cfg, 4, deltas);
    note($sformatf("%0d key differences that keep the index tuple", deltas.size()));
    if (deltas.size() < 4) fail("fewer than four tuple-preserving key differences found");

    // Groups of keys that share one tuple, each a different key
    for (int unsigned g = 0; g < 20; g++) begin
      base = rng.key();
      for (int unsigned m = 0; m < 4; m++) begin
        key = base;
        for (int unsigned d = 0; d < 2; d++) if (m[d]) key ^= deltas[d+2*(g%2)];
        group.push_back(key);
        if (rep_tuple_bits(cfg, key) != rep_tuple_bits(cfg, base)) begin
          fail($sformatf("key %h does not share the tuple of %h", key, base));
        end
      end
    end

    // One at a time: every key of a group is reported
    note("keys of one tuple, one at a time");
    for (int unsigned k = 0; k < 16; k++) push(0, group[k], 16'h1);
    settle();
    check_counters();
    rep_dilute();

    // Two keys of one tuple in one cycle
    note("keys of one tuple on both lanes in one cycle");
    swap_and_drain();
    set_ctrl(1'b0);
    set_gaps(0, 0);
    for (int unsigned k = 16; k < 48; k += 2) begin
      push(0, group[k], 16'h1);
      push(Lanes - 1, group[k+1], 16'h1);
    end
    set_ctrl(1'b1);
    settle();
    check_counters();
    rep_dilute();

    // Sixty-four keys of sixteen tuples fill the filter, the 65th evicts the oldest
    note("filter of aliasing keys");
    swap_and_drain();
    for (int unsigned k = 16; k < 80; k++) push(k % Lanes, group[k], 16'h1);
    for (int unsigned k = 16; k < 80; k++) push(k % Lanes, group[k], 16'h1);
    for (int unsigned k = 0; k < 4; k++) push(0, group[k], 16'h1);
    for (int unsigned k = 16; k < 24; k++) push(0, group[k], 16'h1);
    settle();
    check_counters();
    rep_dilute();

    // Byte mode at a higher threshold, random order at full rate
    note("byte mode, random keys of shared tuples");
    cfg.byte_mode = 1'b1;
    cfg.threshold = 200;
    write_cfg(cfg);
    swap_and_drain();
    for (int unsigned n = 0; n < 3000; n++) begin
      push(n % Lanes, group[rng.below(group.size())], 16'(rng.below(20)));
    end
    settle();
    check_counters();
    rep_dilute();
  endtask

  // ------------------------------------------------------------------
  // A held request meeting a clear of its interrupt bit or counter
  // ------------------------------------------------------------------

  // One held tick request during a drain, with a W1C of INT_STATUS.SWAP_HELD or
  // a clear of HELD_SWAPS placed k cycles after the tick edge
  task automatic rep_held_race(bit counter, int unsigned k, output int offset, output bit value);
    logic [31:0] data;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    apb_write(RegIntStatus, 32'(1 << IntSwapHeld));
    apb_write(RegHeldSwaps, 0);
    cycles(20);
    fork
      tick_pulse();
      begin
        cycles(k);
        if (counter) apb_write(RegHeldSwaps, 0);
        else apb_write(RegIntStatus, 32'(1 << IntSwapHeld));
      end
    join
    offset = int'(apb_done_cycle) - int'(last_tick_edge_cycle);
    if (counter) begin
      apb_read(RegHeldSwaps, data);
      value = data != 0;
    end else begin
      apb_read(RegIntStatus, data);
      value = data[IntSwapHeld];
    end
    if (!model.swap_busy) fail("drain ended before the race was read");
    wait_drain();

    // Clear both once quiet, so the mirrors agree again
    apb_write(RegIntStatus, 32'h1F);
    apb_write(RegHeldSwaps, 0);
  endtask

  // The same event must win over a W1C and lose to an RC clear in one cycle,
  // so the W1C keeps the bit one cycle later than the clear keeps the count.
  task automatic test_rep_held_race();
    top_cfg_t cfg;
    int offset;
    bit value;
    int last_bit_set;
    int first_bit_clear;
    int last_count_set;
    int first_count_clear;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    u_mem.set_latency(1, 10);
    u_mem.set_stalls(0, 0, 0);
    last_bit_set = -100;
    first_bit_clear = 100;
    last_count_set = -100;
    first_count_clear = 100;
    for (int unsigned k = 0; k < 7; k++) begin
      for (int unsigned counter = 0; counter < 2; counter++) begin
        rep_held_race(counter[0], k, offset, value);
        note($sformatf("%s %0d cycles after the tick edge: %s reads %0d",
                       counter ? "HELD_SWAPS clear" : "INT_STATUS.SWAP_HELD W1C", offset,
                       counter ? "HELD_SWAPS nonzero" : "SWAP_HELD", value));
        if (counter) begin
          if (value && offset > last_count_set) last_count_set = offset;
          if (!value && offset < first_count_clear) first_count_clear = offset;
        end else begin
          if (value && offset > last_bit_set) last_bit_set = offset;
          if (!value && offset < first_bit_clear) first_bit_clear = offset;
        end
      end
    end
    note($sformatf("SWAP_HELD kept up to offset %0d, HELD_SWAPS kept up to offset %0d",
                   last_bit_set, last_count_set));
    if (last_bit_set >= first_bit_clear || last_count_set >= first_count_clear) begin
      fail("results are not monotonic in the offset");
    end
    if (last_bit_set != last_count_set + 1) begin
      fail($sformatf("SWAP_HELD kept up to offset %0d and HELD_SWAPS up to %0d; in the cycle of the request the bit must stay set and the cleared counter read 0",
                     last_bit_set, last_count_set));
    end
  endtask

  // One eviction from a full filter, with a W1C of INT_STATUS.FILTER_EVICT or a
  // clear of FILTER_EVICTIONS placed k cycles after the update is accepted
  task automatic rep_evict_race(bit counter, int unsigned k, output int offset, output bit value);
    logic [31:0] data;
    longint unsigned accepted_before;
    accepted_before = accepted_total;
    fork
      push(0, rng.key(), 16'h1);
      begin
        cycles(k);
        if (counter) apb_write(RegFilterEvictions, 0);
        else apb_write(RegIntStatus, 32'(1 << IntFilterEvict));
      end
    join
    wait_lanes_empty();
    if (accepted_total != accepted_before + 1) fail("one update expected");
    offset = int'(apb_done_cycle) - int'(last_accept_cycle);
    cycles(40);
    if (counter) begin
      apb_read(RegFilterEvictions, data);
      value = data != 0;
    end else begin
      apb_read(RegIntStatus, data);
      value = data[IntFilterEvict];
    end
    settle();

    // Clear both once quiet, so the mirrors agree again
    apb_write(RegIntStatus, 32'h1F);
    apb_write(RegFilterEvictions, 0);
  endtask

  task automatic test_rep_evict_race();
    top_cfg_t cfg;
    int offset;
    bit value;
    int last_bit_set;
    int first_bit_clear;
    int last_count_set;
    int first_count_clear;
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    set_gaps(0, 0);
    for (int unsigned n = 0; n < RepFilterKeys; n++) push(0, rng.key(), 16'h1);
    settle();
    last_bit_set = -100;
    first_bit_clear = 100;
    last_count_set = -100;
    first_count_clear = 100;
    for (int unsigned k = 0; k < 40; k++) begin
      for (int unsigned counter = 0; counter < 2; counter++) begin
        rep_evict_race(counter[0], k, offset, value);
        note($sformatf("%s %0d cycles after the acceptance: %s reads %0d",
                       counter ? "FILTER_EVICTIONS clear" : "INT_STATUS.FILTER_EVICT W1C", offset,
                       counter ? "FILTER_EVICTIONS nonzero" : "FILTER_EVICT", value));
        if (counter) begin
          if (value && offset > last_count_set) last_count_set = offset;
          if (!value && offset < first_count_clear) first_count_clear = offset;
        end else begin
          if (value && offset > last_bit_set) last_bit_set = offset;
          if (!value && offset < first_bit_clear) first_bit_clear = offset;
        end
      end
    end
    note($sformatf("FILTER_EVICT kept up to offset %0d, FILTER_EVICTIONS kept up to offset %0d",
                   last_bit_set, last_count_set));
    if (last_bit_set < 0 || first_count_clear > 39) fail("the sweep did not reach the eviction");
    if (last_bit_set >= first_bit_clear || last_count_set >= first_count_clear) begin
      fail("results are not monotonic in the offset");
    end
    if (last_bit_set != last_count_set + 1) begin
      fail($sformatf("FILTER_EVICT kept up to offset %0d and FILTER_EVICTIONS up to %0d; in the cycle of the eviction the bit must stay set and the cleared counter read 0",
                     last_bit_set, last_count_set));
    end
  endtask

  // A request that merges into a held swap after INT_STATUS.SWAP_HELD was cleared
  task automatic test_rep_merge_interrupt();
    top_cfg_t cfg;
    logic [31:0] status;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    apb_write(RegIntEnable, 32'(1 << IntSwapHeld));
    u_mem.set_latency(60, 120);
    rep_traffic(300, 60);
    settle();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    expect_reg(RegIntStatus, 32'(1 << IntSwapHeld), "INT_STATUS.SWAP_HELD after a held request",
               32'(1 << IntSwapHeld));
    apb_write(RegIntStatus, 32'(1 << IntSwapHeld));
    expect_reg(RegIntStatus, 0, "INT_STATUS.SWAP_HELD after its clear", 32'(1 << IntSwapHeld));
    if (irq !== 1'b0) fail("irq_o high after INT_STATUS.SWAP_HELD was cleared");
    note("request merging into the held swap");
    apb_write(RegCmd, 32'(1 << CmdSwap));
    tick_pulse();
    rep_status(status, "after merged requests");
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after merged requests");
    expect_reg(RegIntStatus, 32'(int_status_q), "INT_STATUS after merged requests",
               32'(1 << IntSwapHeld));
    if (irq !== (int_status_q[IntSwapHeld] ? 1'b1 : 1'b0)) fail("irq_o does not follow SWAP_HELD");
    u_mem.set_latency(1, 40);
    wait_drain();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // FOLDS and STATUS
  // ------------------------------------------------------------------

  task automatic test_rep_folds_status();
    top_cfg_t cfg;
    logic [31:0] status;
    logic [31:0] folds;
    logic [127:0] key;
    tuple_t tuple;
    bit seen[tuple_t];
    int unsigned pushed;
    bit copy_before;

    // Reset and the clear
    check_first_cycle = 1'b1;
    apply_reset();
    rep_status(status, "in the clear");
    if (!status[StatusClearing] || status[StatusIdle]) begin
      fail($sformatf("STATUS 0x%02h in the clear, expected CLEARING 1 and IDLE 0", status[7:0]));
    end
    wait_clear();
    cfg = random_cfg(0, 1'b0);
    write_cfg(cfg);
    expect_reg(RegStatus, 32'h40, "STATUS after the clear", 32'h7F);
    set_ctrl(1'b1);

    // One update at a time on an idle block never folds
    note("repeated key, one update at a time");
    key = rng.key();
    for (int unsigned n = 0; n < 20; n++) begin
      push(n % Lanes, key, 16'h1);
      wait_lanes_empty();
      cycles(60);
      expect_reg(RegStatus, 32'h40, "STATUS.IDLE between single updates", 32'h4F);
    end
    expect_reg(RegFolds, 0, "FOLDS for updates sent one at a time");

    // Distinct index tuples at full rate never fold
    note("distinct tuples at full rate");
    set_gaps(0, 0);
    pushed = 0;
    while (pushed < 4000) begin
      key = rng.key();
      tuple = key_tuple(model.cfg, model.mask_key(key));
      if (seen.exists(tuple)) continue;
      seen[tuple] = 1'b1;
      push(pushed % Lanes, key, 16'h1);
      pushed++;
    end
    settle();
    check_counters();
    expect_reg(RegFolds, 0, "FOLDS for distinct index tuples");

    // One key at full rate: FOLDS at most UPDATES - 1, then cleared by a write
    note("one key at full rate");
    apb_write(RegUpdates, 0);
    key = rng.key();
    for (int unsigned n = 0; n < 2000; n++) push(n % Lanes, key, 16'h1);
    settle();
    check_counters();
    apb_read(RegFolds, folds);
    note($sformatf("FOLDS %0d over 2000 updates of one key", folds));
    if (folds > 1999) fail($sformatf("FOLDS %0d above 1999 for 2000 updates", folds));
    apb_write(RegFolds, 32'h5555_5555);
    expect_reg(RegFolds, 0, "FOLDS after a clearing write");

    // Updates waiting at a disabled intake are not in the block
    note("updates waiting while disabled");
    set_ctrl(1'b0);
    push(0, rng.key(), 16'h1);
    if (Lanes > 1) push(1, rng.key(), 16'h1);
    cycles(40);
    apb_read(RegStatus, status);
    note($sformatf("STATUS 0x%02h with updates waiting at a disabled intake", status[7:0]));
    if (!status[StatusIdle] || status[StatusSwapBusy]) begin
      fail($sformatf("STATUS 0x%02h with updates only offered, expected IDLE 1", status[7:0]));
    end
    set_ctrl(1'b1);
    settle();
    check_counters();

    // STATUS through a swap and its drain
    note("STATUS through a drain");
    apb_read(RegStatus, status);
    copy_before = status[StatusActiveCopy];
    u_mem.set_latency(40, 80);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    cycles(200);
    apb_read(RegStatus, status);
    if (status[3:0] != 4'b0110 || status[StatusIdle] || status[StatusActiveCopy] == copy_before) begin
      fail($sformatf("STATUS 0x%02h during a drain, expected SWAP_BUSY, DRAINING, copy flipped",
                     status[7:0]));
    end
    wait_drain();
    apb_read(RegStatus, status);
    if (status[3:0] != 4'b0000 || !status[StatusIdle] || status[StatusActiveCopy] == copy_before) begin
      fail($sformatf("STATUS 0x%02h after the drain, expected IDLE and the new copy", status[7:0]));
    end
    u_mem.set_latency(1, 40);

    // Reports held in the queue
    note("STATUS with reports held");
    cfg.threshold = 1;
    write_cfg(cfg);
    swap_and_drain();
    u_sink.hold = 1'b1;
    for (int unsigned k = 0; k < 3; k++) push(0, rng.key(), 16'h1);
    wait_lanes_empty();
    cycles(60);
    apb_read(RegStatus, status);
    note($sformatf("STATUS 0x%02h with three reports held (IDLE is not fixed here)", status[7:0]));
    u_sink.hold = 1'b0;
    settle();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Random rounds around the filter size
  // ------------------------------------------------------------------

  function automatic top_cfg_t rep_random_cfg();
    top_cfg_t cfg;
    int unsigned draw;
    cfg = random_cfg(1, rng.chance(50));
    for (int unsigned n = 0; n < 4; n++) begin
      draw = rng.below(6);
      if (draw == 0) cfg.key_mask[32*n+:32] = 32'h0;
      else if (draw == 1) cfg.key_mask[32*n+:32] = rng.next() | rng.next();
    end
    draw = rng.below(10);
    if (draw < 4) cfg.threshold = 1 + rng.below(4);
    else if (draw < 8) cfg.threshold = cfg.byte_mode ? 100 + rng.below(20000) : 5 + rng.below(30);
    else if (draw < 9) cfg.threshold = 0;
    else cfg.threshold = 32'hFFFF_FFFF - rng.below(3);
    return cfg;
  endfunction

  function automatic logic [15:0] rep_random_weight();
    int unsigned draw;
    draw = rng.below(100);
    if (draw < 10) return 16'h0;
    if (draw < 13) return 16'hFFFF;
    if (draw < 60) return 16'(1 + rng.below(8));
    return 16'(rng.next());
  endfunction

  // One round of keys from a pool, aliased in masked-off bits, some pairs in one cycle
  task automatic rep_random_traffic(logic [127:0] pool[$], int unsigned count);
    logic [127:0] key;
    for (int unsigned n = 0; n < count; n++) begin
      key = rng.chance(8) ? rng.key() : pool[rng.below(pool.size())];
      if (rng.chance(30)) begin
        push(0, rep_alias(key, model.pending.key_mask & model.cfg.key_mask), rep_random_weight());
        if (Lanes > 1) begin
          push(1, rep_alias(key, model.pending.key_mask & model.cfg.key_mask),
               rep_random_weight());
        end
      end else begin
        push(rng.below(Lanes), rep_alias(key, model.pending.key_mask & model.cfg.key_mask),
             rep_random_weight());
      end
    end
  endtask

  task automatic test_rep_random();
    top_cfg_t cfg;
    logic [127:0] pool[$];
    int unsigned rounds;
    int unsigned sizes[6];
    int unsigned action;
    sizes = '{40, 63, 64, 65, 70, 200};
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 10;
    cfg = rep_random_cfg();
    start(cfg);
    calibrate_cmd_delay();
    apb_write(RegIntEnable, 32'(rng.next()));
    for (int unsigned round = 0; round < rounds; round++) begin
      pool.delete();
      for (int unsigned k = 0; k < sizes[rng.below(6)]; k++) pool.push_back(rng.key());
      set_gaps(rng.chance(40) ? 0 : rng.below(50), rng.chance(40) ? 0 : rng.below(50));
      u_sink.stall_percent = rng.chance(40) ? 0 : rng.below(80);
      u_mem.set_latency(1, 10 + rng.below(60));
      u_mem.set_stalls(rng.below(20), rng.below(20), rng.below(10));
      action = rng.below(4);
      note($sformatf("round %0d: %0d keys, action %0d, threshold %0d, byte mode %0d, mask %h",
                     round, pool.size(), action, model.cfg.threshold, model.cfg.byte_mode,
                     model.cfg.key_mask));
      rep_random_traffic(pool, 2000 + rng.below(3000));
      case (action)
        0: begin
          // New set at a marker under traffic
          wait_accepted(accepted_total + 300 + rng.below(800));
          write_cfg(rep_random_cfg());
          rep_swap_midstream(50 + rng.below(400));
        end
        1: begin
          // Held sink while updates stream in
          cycles(100 + rng.below(500));
          u_sink.hold = 1'b1;
          cycles(200 + rng.below(1500));
          u_sink.hold = 1'b0;
        end
        2: begin
          // Swap under traffic with the set unchanged
          rep_swap_midstream(200 + rng.below(1000));
        end
        default: ;
      endcase
      settle();
      wait_drain();
      check_counters();
      if (rng.chance(30)) begin
        apb_write(RegReports + 12'(4 * rng.below(2)), 0);
        apb_write(RegIntStatus, 32'h1F);
      end

      // New set at once while disabled with an empty copy, or at the next marker
      if (rng.chance(50)) begin
        swap_and_drain();
        set_ctrl(1'b0);
        write_cfg(rep_random_cfg());
        rep_expect_apply_pending("after CMD.APPLY while disabled");
        set_ctrl(1'b1);
      end else begin
        write_cfg(rep_random_cfg());
        rep_expect_apply_pending("after CMD.APPLY while enabled");
        swap_and_drain();
      end
    end
  endtask

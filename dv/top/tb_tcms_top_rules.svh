// Register, epoch and request-meeting rule tests

  localparam int unsigned RulesPause = 9000;
  localparam int unsigned RulesLongPeriod = 60000;
  localparam int unsigned RulesMidPeriod = 45000;
  localparam int unsigned RulesAimTries = 20;

  // Cycles in which every lane was accepted
  longint unsigned rules_full_accept_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && lane_ready && s_tvalid == '1) begin
      rules_full_accept_cycle = now();
    end
  end

  // Traffic of a small key pool, with noise in key word 2 and varied weights
  task automatic rules_traffic(int unsigned count, int unsigned salt);
    logic [127:0] key;
    for (int unsigned n = 0; n < count; n++) begin
      key = flow_key(rng.below(30), salt);
      if (rng.chance(50)) key[95:64] = key[95:64] ^ rng.next();
      push(n % Lanes, key, 16'(1 + rng.below(200)));
    end
  endtask

  // Write CTRL and return the cycle of its access phase
  task automatic rules_ctrl(bit enable, bit timer, bit tick, output longint unsigned access);
    set_ctrl(enable, timer, tick);
    access = apb_done_cycle;
  endtask

  // Check that a timer marker came within the window after the timer could fire
  function automatic void rules_marker_window(longint unsigned from, longint unsigned slack,
                                              string label);
    note($sformatf("%s: marker %0d cycles after the cycle the timer could fire", label,
                   longint'(last_marker_cycle) - longint'(from)));
    if (last_marker_cycle <= from || last_marker_cycle > from + slack + 2) begin
      fail($sformatf("%s: marker in cycle %0d, expected in cycles %0d to %0d", label,
                     last_marker_cycle, from + 1, from + slack + 2));
    end
  endfunction

  // ------------------------------------------------------------------
  // Epoch timer
  // ------------------------------------------------------------------

  // The timer holds its count while stopped and PERIOD applies to the running count
  task automatic test_rules_timer_hold();
    top_cfg_t        cfg;
    longint unsigned previous;
    longint unsigned current;
    longint unsigned next;
    longint unsigned base_spacing;
    longint unsigned slack;
    longint unsigned off;
    longint unsigned on;
    longint unsigned write_cycle;
    int unsigned     markers_before;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    for (int unsigned n = 0; n < 1000; n++) begin
      push(n % Lanes, random_key_from(300, 81), 16'h1);
    end
    settle();

    // Spacing at the lower limit
    apb_write(RegPeriod, PeriodMin);
    marker_watch = 1'b1;
    marker_watch_from = now();
    set_ctrl(1'b1, 1'b1, 1'b0);
    wait_marker(3 * PeriodMin);
    previous = last_marker_cycle;
    timer_marker(current);
    base_spacing = current - previous;
    slack = base_spacing - PeriodMin;
    note($sformatf("timer markers %0d cycles apart at PERIOD %0d", base_spacing, PeriodMin));
    if (base_spacing < PeriodMin) begin
      fail($sformatf("timer markers %0d cycles apart, below PERIOD %0d", base_spacing, PeriodMin));
      slack = 0;
    end

    // Stop the timer with CTRL.TIMER_EN; it must keep its count
    note("timer stopped by CTRL.TIMER_EN in mid-count");
    while (now() < current + 15000) @(posedge clk);
    rules_ctrl(1'b1, 1'b0, 1'b0, off);
    cycles(RulesPause + rng.below(500));
    rules_ctrl(1'b1, 1'b1, 1'b0, on);
    timer_marker(next);
    note($sformatf("timer stopped for %0d cycles, markers %0d cycles apart", on - off,
                   next - current));
    if (next - current != base_spacing + (on - off)) begin
      fail($sformatf("timer markers %0d cycles apart around a %0d-cycle stop by TIMER_EN, expected %0d",
                     next - current, on - off, base_spacing + (on - off)));
    end
    current = next;

    // Stop it with CTRL.ENABLE; it must keep its count
    note("timer stopped by CTRL.ENABLE in mid-count");
    while (now() < current + 22000) @(posedge clk);
    rules_ctrl(1'b0, 1'b1, 1'b0, off);
    cycles(RulesPause + rng.below(500));
    rules_ctrl(1'b1, 1'b1, 1'b0, on);
    timer_marker(next);
    note($sformatf("block disabled for %0d cycles, markers %0d cycles apart", on - off,
                   next - current));
    if (next - current != base_spacing + (on - off)) begin
      fail($sformatf("timer markers %0d cycles apart around a %0d-cycle stop by ENABLE, expected %0d",
                     next - current, on - off, base_spacing + (on - off)));
    end
    current = next;

    // Lower PERIOD to a value the running count has not reached
    note("PERIOD lowered ahead of the running count");
    apb_write(RegPeriod, RulesLongPeriod);
    while (now() < current + 25000) @(posedge clk);
    apb_write(RegPeriod, RulesMidPeriod);
    timer_marker(next);
    if (next - current != RulesMidPeriod + slack) begin
      fail($sformatf("timer marker %0d cycles after the last, PERIOD lowered to %0d at count 25000, expected %0d",
                     next - current, RulesMidPeriod, RulesMidPeriod + slack));
    end
    current = next;

    // Lower PERIOD below the running count: a request follows at once
    note("PERIOD lowered below the running count");
    apb_write(RegPeriod, RulesLongPeriod);
    wait_drain();
    while (now() < current + 50000) @(posedge clk);
    marker_watch = 1'b1;
    marker_watch_from = now();
    apb_write(RegPeriod, PeriodMin);
    write_cycle = apb_done_cycle;
    wait_marker(3 * PeriodMin);
    rules_marker_window(write_cycle, slack, "PERIOD lowered below a running count of 50000");
    current = last_marker_cycle;

    // Lower it below the count while the timer is stopped: no request until it runs
    note("PERIOD lowered below the count while the timer is stopped");
    apb_write(RegPeriod, RulesLongPeriod);
    wait_drain();
    while (now() < current + 50000) @(posedge clk);
    rules_ctrl(1'b1, 1'b0, 1'b0, off);
    apb_write(RegPeriod, PeriodMin);
    markers_before = markers_seen;
    cycles(3000);
    expect_reg(RegEpoch, model.epoch, "EPOCH with the timer stopped past a lowered PERIOD");
    if (markers_seen != markers_before) fail("marker while the timer was stopped");
    marker_watch = 1'b1;
    marker_watch_from = now();
    rules_ctrl(1'b1, 1'b1, 1'b0, on);
    wait_marker(3 * PeriodMin);
    rules_marker_window(on, slack, "timer restarted past a lowered PERIOD");
    set_ctrl(1'b1);
    wait_drain();
    check_counters();
  endtask

  // Read HELD_SWAPS at a cycle and compare it with a count given by the test
  task automatic rules_held_at(longint unsigned at, int unsigned expected, string label);
    while (now() < at) @(posedge clk);
    expect_reg(RegHeldSwaps, expected, label);
  endtask

  // A drain that spans two timer periods: two held requests, one swap, a fresh count
  task automatic test_rules_timer_held();
    top_cfg_t        cfg;
    longint unsigned previous;
    longint unsigned current;
    longint unsigned base_spacing;
    longint unsigned held_marker;
    longint unsigned next;
    int unsigned     markers_before;
    logic     [31:0] status;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    rules_traffic(800, 101);
    settle();
    apb_write(RegPeriod, PeriodMin);
    marker_watch = 1'b1;
    marker_watch_from = now();
    set_ctrl(1'b1, 1'b1, 1'b0);
    wait_marker(3 * PeriodMin);
    previous = last_marker_cycle;
    timer_marker(current);
    base_spacing = current - previous;
    note($sformatf("timer markers %0d cycles apart at PERIOD %0d", base_spacing, PeriodMin));

    // Slow memory, so the next drain outlasts two periods
    wait_drain();
    rules_traffic(800, 102);
    settle();
    u_mem.set_latency(1000, 1100);
    timer_marker(current);
    note("timer running through a slow drain");
    rules_held_at(current + base_spacing - 200, 0, "HELD_SWAPS before the timer falls due in the drain");
    model.reg_held_swaps++;
    held_pending = 1'b1;
    int_status_q[IntSwapHeld] = 1'b1;
    rules_held_at(current + base_spacing + 200, 1, "HELD_SWAPS after one timer period in the drain");
    apb_read(RegStatus, status);
    if (!status[StatusHeld]) fail("STATUS.HELD not set by a timer request during a drain");
    rules_held_at(current + 2 * base_spacing - 400, 1,
                  "HELD_SWAPS before the timer falls due again in the drain");
    model.reg_held_swaps++;
    rules_held_at(current + 2 * base_spacing + 200, 2, "HELD_SWAPS after two timer periods in the drain");
    if (!model.swap_busy) fail("drain ended before the second timer request; the memory is not slow enough");
    u_mem.set_latency(1, 40);

    // One swap in the cycle after the drain, then a full period to the next timer marker
    markers_before = markers_seen;
    while (markers_seen == markers_before && now() < current + 400000) @(posedge clk);
    after_monitor();
    held_marker = last_marker_cycle;
    if (markers_seen != markers_before + 1) fail("held timer swap never started");
    if (held_marker != drain_last_b_cycle + 1) begin
      fail($sformatf("held timer swap in cycle %0d, last write response in cycle %0d",
                     held_marker, drain_last_b_cycle));
    end
    timer_marker(next);
    note($sformatf("timer marker %0d cycles after the held swap", next - held_marker));
    if (next - held_marker != base_spacing) begin
      fail($sformatf("timer marker %0d cycles after the held swap, expected %0d",
                     next - held_marker, base_spacing));
    end
    set_ctrl(1'b1);
    wait_drain();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // External tick
  // ------------------------------------------------------------------

  // Only a rising edge with CTRL.TICK_EN set requests a swap, and every edge counts
  task automatic test_rules_tick_edges();
    top_cfg_t    cfg;
    int unsigned markers_before;
    int unsigned pulses;
    logic [31:0] status;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b0);
    rules_traffic(500, 82);
    settle();

    // An edge with TICK_EN at 0
    note("tick edge with CTRL.TICK_EN 0");
    markers_before = markers_seen;
    tick_pulse();
    cycles(100);
    expect_reg(RegEpoch, 0, "EPOCH after a tick edge with TICK_EN 0");

    // TICK_EN set while the tick is already high is no edge
    note("CTRL.TICK_EN set while epoch_tick_i is high");
    #(TickSkew);
    epoch_tick = 1'b1;
    cycles(12);
    set_ctrl(1'b1, 1'b0, 1'b1);
    cycles(40);
    #(TickSkew);
    epoch_tick = 1'b0;
    cycles(40);
    expect_reg(RegEpoch, 0, "EPOCH after TICK_EN was set under a high tick");
    expect_reg(RegHeldSwaps, 0, "HELD_SWAPS after TICK_EN was set under a high tick");
    if (markers_seen != markers_before) fail("swap without a tick edge");

    // A long high level makes one swap
    note("tick high for longer than a drain");
    calibrate_tick_delay();
    tick_pulse(30000, 10);
    wait_drain();
    if (markers_seen != markers_before + 2) begin
      fail($sformatf("%0d markers for two tick edges", markers_seen - markers_before));
    end
    expect_reg(RegEpoch, 2, "EPOCH after two tick edges");

    // Pulses at the minimum width during a drain: each edge is held and counted
    note("minimum-width tick pulses during a drain");
    rules_traffic(500, 83);
    settle();
    u_mem.set_latency(200, 260);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    cycles(300);
    pulses = 6;
    for (int unsigned p = 0; p < pulses; p++) begin
      tick_pulse(2, 2);
    end
    apb_read(RegStatus, status);
    if (!status[StatusHeld]) fail("STATUS.HELD not set by tick edges during a drain");
    expect_reg(RegHeldSwaps, pulses, "HELD_SWAPS after minimum-width tick pulses");

    // Edges with TICK_EN at 0 during the drain are not requests
    set_ctrl(1'b1, 1'b0, 1'b0);
    tick_pulse(2, 2);
    tick_pulse(2, 2);
    expect_reg(RegHeldSwaps, pulses, "HELD_SWAPS after tick edges with TICK_EN 0");
    if (!model.swap_busy) fail("drain ended before the tick pulses were made");
    markers_before = markers_seen;
    u_mem.set_latency(1, 40);
    wait_drain();
    wait_drain();
    if (markers_seen != markers_before + 1) begin
      fail($sformatf("%0d swaps from held tick edges, expected one", markers_seen - markers_before));
    end
    rules_traffic(300, 84);
    settle();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Requests during the clear after reset
  // ------------------------------------------------------------------

  task automatic rules_hold_in_clear(bit enable);
    logic [31:0] status;
    bit          in_clear;
    apply_reset();

    // A command whose setup phase falls in the first cycle, then a tick edge
    apb_write(RegCmd, 32'(1 << CmdSwap));
    set_ctrl(enable, 1'b0, 1'b1);
    if (enable) begin
      set_gaps(0, 0);
      rules_traffic(400, 85);
    end
    tick_pulse(2, 2);
    apb_read(RegStatus, status);
    in_clear = status[StatusClearing];
    note($sformatf("STATUS 0x%02h after two requests in the clear", status[7:0]));
    if (!in_clear) begin
      fail("clear ended before the requests; this test needs them inside it");
    end else begin
      if (!status[StatusHeld]) fail("STATUS.HELD not set for requests during the clear");
      expect_reg(RegHeldSwaps, 2, "HELD_SWAPS after two requests during the clear");
      expect_reg(RegIntStatus, 32'(1 << IntSwapHeld), "INT_STATUS after requests during the clear");
    end

    // The held swap comes after the clear, its marker ahead of the waiting updates
    if (enable) begin
      held_pending = 1'b0;
      marker_watch = 1'b1;
      marker_watch_from = now();
      fork
        rules_first_acceptance();
        wait_clear();
      join
    end else begin
      wait_clear();
      marker_while_disabled();
    end
    wait_drain();
    expect_reg(RegEpoch, 1, "EPOCH after the swap held over the clear");
    expect_reg(RegLastEpoch, 0, "LAST_EPOCH after the swap held over the clear");
    set_ctrl(1'b1, 1'b0, 1'b1);
    settle();
    check_counters();
    rules_traffic(400, 86);
    settle();
    swap_and_drain();
    check_counters();
  endtask

  // Print where ready first rises after the clear and where it next falls
  task automatic rules_first_acceptance();
    longint unsigned limit;
    longint unsigned first_ready;
    limit = now() + ClearLimit;
    while (!lane_ready && now() < limit) @(posedge clk);
    first_ready = now();
    @(posedge clk);
    while (lane_ready && now() < limit) @(posedge clk);
    note($sformatf("ready high from cycle %0d (lanes %b), next low in cycle %0d", first_ready,
                   s_tvalid, now()));
  endtask

  // With +clear_lanes the block is enabled and updates wait through the clear
  task automatic test_rules_held_in_clear();
    bit lanes_waiting;
    lanes_waiting = $test$plusargs("clear_lanes");
    rules_hold_in_clear(lanes_waiting);
  endtask

  // ------------------------------------------------------------------
  // Drain responses
  // ------------------------------------------------------------------

  // Wait until the running drain has a number of responses
  task automatic rules_wait_responses(int unsigned count);
    longint unsigned limit;
    limit = now() + 400000;
    while (!(drain_active && drain_b >= count)) begin
      @(posedge clk);
      if (now() > limit) begin
        fail($sformatf("drain never reached %0d responses", count));
        break;
      end
    end
    after_monitor();
  endtask

  // Read STATUS in mid-drain: IMAGE_BAD still shows the last finished drain
  task automatic rules_status_mid_drain(string label);
    logic [31:0] status;
    apb_read(RegStatus, status);
    note($sformatf("STATUS 0x%02h %s", status[7:0], label));
    if (!status[StatusSwapBusy] || !status[StatusDraining]) begin
      fail($sformatf("STATUS 0x%02h %s, expected SWAP_BUSY and DRAINING", status[7:0], label));
    end
    if (status[StatusImageBad] != image_bad_q) begin
      fail($sformatf("STATUS.IMAGE_BAD %0d %s, the last finished drain gives %0d",
                     status[StatusImageBad], label, image_bad_q));
    end
    expect_reg(RegLastEpoch, last_epoch_q, $sformatf("LAST_EPOCH %s", label));
  endtask

  // EXOKAY, SLVERR and DECERR are errors; the first address and IMAGE_BAD follow the drains
  task automatic test_rules_drain_responses();
    top_cfg_t        cfg;
    longint unsigned first_burst;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    u_mem.set_latency(20, 60);
    apb_write(RegDrainBaseHi, 32'h0000_0012);
    apb_write(RegDrainBaseLo, 32'h0034_5000);
    rules_traffic(600, 87);
    settle();
    swap_and_drain();
    check_counters();

    // Epoch 1: one response of each error kind
    note("drain with EXOKAY, DECERR and SLVERR responses");
    rules_traffic(600, 88);
    settle();
    apb_write(RegIntStatus, 32'h1F);
    first_burst = u_mem.aw_count;
    u_mem.inject_response(first_burst + 3, 2'b01);
    u_mem.inject_response(first_burst + 10, 2'b11);
    u_mem.inject_response(first_burst + ImageBursts - 30, 2'b10);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    rules_wait_responses(14);
    rules_status_mid_drain("after two failing responses of the running drain");
    expect_reg(RegDrainErrors, 2, "DRAIN_ERRORS after EXOKAY and DECERR");
    expect_reg(RegIntStatus, 32'(int_status_q), "INT_STATUS in mid-drain");
    if (!int_status_q[IntDrainErr] || int_status_q[IntDrainDone]) begin
      fail("model INT_STATUS in mid-drain is not DRAIN_ERR without DRAIN_DONE");
    end
    expect_reg(RegDrainErrAddrLo, 32'h0034_5000 + 32'(3 * BurstBytes), "DRAIN_ERR_ADDR_LO");
    expect_reg(RegDrainErrAddrHi, 32'h0000_0012, "DRAIN_ERR_ADDR_HI");
    wait_drain();
    check_counters();

    // Epoch 2: a clean drain; IMAGE_BAD stays set until it ends
    note("clean drain after a bad one");
    rules_traffic(600, 89);
    settle();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    rules_wait_responses(40);
    rules_status_mid_drain("during a clean drain after a bad one");

    // The base is read when the drain starts, so a write now moves only the next image
    apb_write(RegDrainBaseLo, 32'h0010_0000);
    wait_drain();
    check_counters();

    // Epoch 3: DRAIN_ERR still set, so the first address is kept
    note("failing drain with INT_STATUS.DRAIN_ERR still set");
    first_burst = u_mem.aw_count;
    u_mem.inject_response(first_burst + 50, 2'b10);
    swap_and_drain();
    check_counters();

    // Epoch 4: DRAIN_ERR cleared, so the next failure is captured above 4 GiB
    note("failing drain after INT_STATUS.DRAIN_ERR was cleared");
    apb_write(RegIntStatus, 32'(1 << IntDrainErr));
    apb_write(RegDrainBaseHi, 32'h0000_00AB);
    apb_write(RegDrainBaseLo, 32'h8000_0000);
    rules_traffic(600, 90);
    settle();
    first_burst = u_mem.aw_count;
    u_mem.inject_response(first_burst + ImageBursts - 24, 2'b01);
    u_mem.inject_response(first_burst + ImageBursts - 23, 2'b11);
    swap_and_drain();
    check_counters();
    expect_reg(RegDrainErrAddrHi, 32'h0000_00AB, "DRAIN_ERR_ADDR_HI after a new capture");
    expect_reg(RegDrainErrAddrLo, 32'h8000_0000 + 32'((ImageBursts - 24) * BurstBytes),
               "DRAIN_ERR_ADDR_LO after a new capture");
    expect_reg(RegDrainErrors, 6, "DRAIN_ERRORS after six failing responses");
  endtask

  // ------------------------------------------------------------------
  // Counters and IDLE
  // ------------------------------------------------------------------

  // Clears of UPDATES and STALL_CYCLES in cycles in which they count
  task automatic test_rules_counter_clears();
    top_cfg_t cfg;
    logic [31:0] status;
    int unsigned tries;
    longint unsigned received_before;
    cfg = random_cfg(0, 1'b0);
    start(cfg);

    // UPDATES cleared while every lane is accepted
    note("UPDATES cleared in a cycle in which every lane is accepted");
    set_gaps(0, 0);
    for (int unsigned n = 0; n < 8000; n++) push(n % Lanes, rng.key(), 16'h1);
    wait_accepted(accepted_total + 500);
    tries = 0;
    do begin
      apb_write(RegUpdates, 32'h0);
      tries++;
    end while (rules_full_accept_cycle != apb_done_cycle && tries < RulesAimTries &&
               lanes_queued() > 200);
    if (rules_full_accept_cycle != apb_done_cycle) begin
      fail("no UPDATES clear landed on a cycle in which every lane was accepted");
    end else begin
      note($sformatf("UPDATES cleared in cycle %0d with %0d lanes accepted, try %0d",
                     apb_done_cycle, Lanes, tries));
    end
    settle();
    check_counters();

    // STALL_CYCLES cleared while both lanes wait at a disabled intake
    note("STALL_CYCLES cleared in a stalled cycle");
    set_ctrl(1'b0);
    for (int unsigned n = 0; n < 2 * Lanes; n++) push(n % Lanes, rng.key(), 16'h1);
    cycles(30);
    if (s_tvalid == '0) fail("no lane offers an update at the disabled intake");
    apb_write(RegStallCycles, 32'h0);
    cycles(17);
    set_ctrl(1'b1);
    settle();
    check_counters();

    // REPORTS counts a queued report before its transfer, and the block is not idle
    note("report held at the sink");
    set_ctrl(1'b0);
    cfg.threshold = 1;
    write_cfg(cfg);
    set_ctrl(1'b1);
    swap_and_drain();
    apb_write(RegReports, 32'h0);
    u_sink.hold = 1'b1;
    received_before = reports_received;
    push(0, rng.key(), 16'h1);
    wait_lanes_empty();
    cycles(200);
    expect_reg(RegReports, 1, "REPORTS with one report waiting for m_axis_tready_i");
    expect_reg(RegUpdates, model.reg_updates, "UPDATES with one report waiting");
    apb_read(RegStatus, status);
    note($sformatf("STATUS 0x%02h with one report waiting", status[7:0]));
    if (status[StatusIdle]) fail("STATUS.IDLE set while an update's report has not been transferred");
    if (reports_received != received_before) fail("report transferred while the sink held it");
    u_sink.hold = 1'b0;
    settle();
    apb_read(RegStatus, status);
    if (!status[StatusIdle]) fail("STATUS.IDLE not set after the report was transferred");
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Requests from two sources in one cycle while a swap is in progress
  // ------------------------------------------------------------------

  // Aim CMD.SWAP and a tick edge at request cycles that differ by an offset
  task automatic rules_aim_pair(int offset, int unsigned expected_count);
    longint unsigned target;
    longint unsigned tick_target;
    longint unsigned held_before;
    int              got_offset;
    logic     [31:0] held;
    held_before = model.reg_held_swaps;
    target = now() + 40 + cmd_marker_delay + tick_marker_delay;

    // Keep the sum unsigned: an int offset in an unsigned compare is zero-extended
    if (offset < 0) tick_target = target - 64'(-offset);
    else tick_target = target + 64'(offset);
    fork
      begin
        while (now() + 2 + cmd_marker_delay < target) @(posedge clk);
        apb_write(RegCmd, 32'(1 << CmdSwap));
      end
      begin
        while (now() + 1 + tick_marker_delay < tick_target) @(posedge clk);
        tick_pulse(2, 4);
      end
    join
    cycles(4);
    got_offset = int'((longint'(last_tick_edge_cycle) + tick_marker_delay) -
                      (longint'(last_cmd_swap_cycle) + cmd_marker_delay));
    if (got_offset != offset) begin
      fail($sformatf("tick aimed %0d cycles after the command landed %0d cycles after it", offset,
                     got_offset));
    end

    // The model counted both; one cycle counts once
    model.reg_held_swaps = held_before + expected_count;
    apb_read(RegHeldSwaps, held);
    note($sformatf("command and tick %0d cycles apart: HELD_SWAPS %0d -> %0d, expected +%0d",
                   got_offset, held_before, held, expected_count));
    tb_log::check_register(now(), $sformatf("HELD_SWAPS after requests %0d cycles apart", offset),
                           held, 32'(held_before + expected_count), '1);
  endtask

  task automatic test_rules_held_sources_once();
    top_cfg_t    cfg;
    int unsigned markers_before;
    logic [31:0] status;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_cmd_delay();
    calibrate_tick_delay();
    rules_traffic(600, 91);
    settle();
    u_mem.set_latency(900, 1000);

    // A swap in progress with nothing held, then one held
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    cycles(300);
    markers_before = markers_seen;
    note("command and tick in one cycle during a drain, nothing held");
    rules_aim_pair(0, 1);
    apb_read(RegStatus, status);
    if (!status[StatusHeld]) fail("STATUS.HELD not set by requests during a drain");
    note("command and tick in one cycle while a swap is held");
    rules_aim_pair(0, 1);
    note("command and tick in neighbouring cycles while a swap is held");
    rules_aim_pair(1, 2);
    rules_aim_pair(-1, 2);
    rules_aim_pair(0, 1);
    if (!model.swap_busy) fail("drain ended before the requests were made");
    u_mem.set_latency(1, 40);
    wait_drain();
    wait_drain();
    if (markers_seen != markers_before + 1) begin
      fail($sformatf("%0d swaps from the held requests, expected one",
                     markers_seen - markers_before));
    end
    expect_reg(RegEpoch, model.epoch, "EPOCH after the held swap");
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Pending registers written in the marker cycle
  // ------------------------------------------------------------------

  // One pending register written in the cycle a tick marker is taken
  task automatic rules_write_on_marker(logic [11:0] addr, logic [31:0] value, string name);
    longint unsigned write_cycle;
    fork
      tick_pulse();
      begin
        cycles(tick_marker_delay - 1);
        apb_write(addr, value);
        write_cycle = apb_done_cycle;
      end
    join
    wait_marker();
    note($sformatf("%s written in cycle %0d, marker in cycle %0d", name, write_cycle,
                   last_marker_cycle));
    if (write_cycle != last_marker_cycle) begin
      fail($sformatf("%s write missed the marker cycle by %0d", name,
                     longint'(write_cycle) - longint'(last_marker_cycle)));
    end
  endtask

  task automatic test_rules_marker_pending();
    top_cfg_t    cfg;
    top_cfg_t    next_cfg;
    logic [11:0] addr [3];
    string       name [3];
    logic [31:0] value;
    addr = '{RegSeed0 + 12'h4, RegKeyMask0 + 12'h8, RegMode};
    name = '{"SEED1", "KEY_MASK2", "MODE"};
    cfg = random_cfg(400, 1'b1);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_tick_delay();
    if (tick_marker_delay < 2) begin
      fail("tick to marker too short to land a write on the marker");
      return;
    end
    rules_traffic(400, 92);
    settle();

    for (int unsigned k = 0; k < 3; k++) begin
      // A new set armed by CMD.APPLY, then one register written on the marker
      note($sformatf("%s written in the marker cycle with a new set armed", name[k]));
      next_cfg = random_cfg(k == 2 ? 30 : 400, k != 2);
      next_cfg.key_mask[95:64] = rng.next() | rng.next();
      write_cfg(next_cfg);
      value = (k == 2) ? 32'(!next_cfg.byte_mode) : rng.next();
      rules_write_on_marker(addr[k], value, name[k]);
      wait_drain();
      rep_expect_apply_pending("after the marker that took the armed set");
      expect_reg(addr[k], value, $sformatf("%s read back after its write on the marker", name[k]));
      rules_traffic(500, 93 + k);
      settle();

      // A swap without CMD.APPLY keeps the set, CMD.APPLY then brings the value in
      swap_and_drain();
      rules_traffic(500, 96 + k);
      settle();
      apb_write(RegCmd, 32'(1 << CmdApply));
      swap_and_drain();
      rules_traffic(500, 99 + k);
      settle();
      swap_and_drain();
      check_counters();
    end

    // SWAP and APPLY in one write: the set takes effect at that swap's marker
    note("CMD.SWAP and CMD.APPLY in one write");
    next_cfg = random_cfg(300, 1'b1);
    next_cfg.key_mask[95:64] = rng.next();
    write_cfg(next_cfg, 1'b0);
    apb_write(RegCmd, 32'((1 << CmdSwap) | (1 << CmdApply)));
    wait_marker();
    wait_drain();
    rep_expect_apply_pending("after the marker of a write of SWAP and APPLY");
    rules_traffic(500, 104);
    settle();
    swap_and_drain();
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Filter replacement
  // ------------------------------------------------------------------

  // Hits do not renew an entry: the 65th key replaces the first key entered
  task automatic test_rules_filter_oldest();
    top_cfg_t     cfg;
    logic [127:0] keys[68];
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    foreach (keys[k]) keys[k] = rng.key();

    note("64 keys enter the filter");
    for (int unsigned k = 0; k < RepFilterKeys; k++) push(0, keys[k], 16'h1);
    settle();
    check_counters();

    note("the oldest entry is hit on every lane");
    for (int unsigned n = 0; n < 4; n++) begin
      for (int unsigned l = 0; l < Lanes; l++) push(l, keys[0], 16'h1);
    end
    settle();
    expect_reg(RegReports, RepFilterKeys, "REPORTS after hits of the oldest entry");

    note("a 65th key, then the first two keys again");
    push(0, keys[64], 16'h1);
    settle();
    push(0, keys[2], 16'h1);
    push(0, keys[0], 16'h1);
    push(0, keys[2], 16'h1);
    push(0, keys[1], 16'h1);
    settle();
    check_counters();
    expect_reg(RegFilterEvictions, 3, "FILTER_EVICTIONS after three replacements");

    // Both lanes: a new key and a hit of the entry it replaces, in one cycle
    note("a replacement and a hit of the replaced key in one cycle");
    set_ctrl(1'b0);
    push(0, keys[65], 16'h1);
    if (Lanes > 1) push(1, keys[3], 16'h1);
    else push(0, keys[3], 16'h1);
    set_ctrl(1'b1);
    settle();
    check_counters();
  endtask

  task automatic test_rules(string name);
    case (name)
      "rules_timer_hold": test_rules_timer_hold();
      "rules_timer_held": test_rules_timer_held();
      "rules_tick_edges": test_rules_tick_edges();
      "rules_held_in_clear": test_rules_held_in_clear();
      "rules_drain_responses": test_rules_drain_responses();
      "rules_counter_clears": test_rules_counter_clears();
      "rules_held_sources_once": test_rules_held_sources_once();
      "rules_marker_pending": test_rules_marker_pending();
      "rules_filter_oldest": test_rules_filter_oldest();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

// Randomized stress test

  localparam int unsigned StressHotKeys = 6;
  localparam int unsigned StressZipfFlows = 4000;
  localparam int unsigned StressLaneLowWater = 48;
  localparam int unsigned StressSaturationItems = 80000;
  localparam int unsigned StressHoldMax = 1800;
  localparam int unsigned StressTimerGuard = 400;
  localparam logic [15:0] StressWeightMax = 16'hFFFF;

  typedef enum int {
    StressNormal,
    StressSaturation,
    StressTimerStart,
    StressTimerStop,
    StressResetTraffic,
    StressResetDrain
  } stress_round_e;

  // Traffic profile of one round
  typedef struct {
    int unsigned hot_percent;
    int unsigned uniform_percent;
    int unsigned pair_percent;
    int unsigned weight_kind;
    int unsigned sparse_gap;
    int unsigned burst_percent;
    int unsigned swap_percent;
  } stress_profile_t;

  tb_random                      stress_rng;
  tb_random                      stress_feed_rng;
  tb_zipf                        stress_zipf;
  stress_profile_t               stress_profile;
  logic            [127:0]       stress_hot           [StressHotKeys];
  bit                            stress_feed_on = 1'b0;
  bit                            stress_saturating = 1'b0;
  int unsigned                   stress_saturate_left = 0;
  longint unsigned               stress_phase_end = 0;
  bit                            stress_timer_on = 1'b0;
  longint unsigned               stress_timer_period = 0;
  longint unsigned               stress_timer_restart = 0;
  longint unsigned               stress_hold_until = 0;
  bit                            stress_copy_known = 1'b0;
  bit                            stress_copy_bit;
  int unsigned                   stress_copy_epoch;
  int unsigned                   stress_ops = 0;
  int unsigned                   stress_resets = 0;
  int unsigned                   stress_stall_sample = 0;
  bit                            stress_verbose = 1'b0;
  int unsigned                   stress_markers_prev = 0;
  bit                            stress_marker_open = 1'b0;
  longint unsigned               stress_marker_spread = 0;

  function automatic longint unsigned stress_timer_due();
    longint unsigned base;
    base = (last_marker_cycle > stress_timer_restart) ? last_marker_cycle : stress_timer_restart;
    return base + stress_timer_period;
  endfunction

  // Whether no swap is requested, held or in progress
  function automatic bit stress_swap_quiet();
    return !model.swap_busy && !marker_watch && !held_pending;
  endfunction

  // Whether a timer request is far enough away for a register change
  function automatic bit stress_timer_far();
    return !stress_timer_on || stress_timer_due() > now() + StressTimerGuard;
  endfunction

  // A marker is placed at the first cycle with ready low once it is due. When
  // ready stays low because the queues are full, the block may take it later
  // in the same run of low cycles. The update order is the same either way,
  // but requests, configuration writes and the timer restart would not be, so
  // the run is tracked until ready rises again.
  always @(negedge clk) begin
    if (model != null) begin
      if (markers_seen != stress_markers_prev) begin
        stress_markers_prev = markers_seen;
        stress_marker_open = 1'b1;
        stress_marker_spread = 0;
      end else if (stress_marker_open) begin
        if (lane_ready === 1'b1 || !rst_n) begin
          stress_marker_open = 1'b0;
        end else begin
          stress_marker_spread++;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Stimulus values
  // ------------------------------------------------------------------

  function automatic logic [31:0] stress_threshold();
    int unsigned draw;
    draw = stress_rng.below(100);
    if (draw < 15) return 0;
    if (draw < 30) return 1 + stress_rng.below(4);
    if (draw < 60) return 5 + stress_rng.below(200);
    if (draw < 75) return 1000 + stress_rng.below(100000);
    if (draw < 90) return 32'(1 << (20 + stress_rng.below(12)));
    return 32'hFFFF_FFFF;
  endfunction

  function automatic top_cfg_t stress_cfg();
    top_cfg_t cfg;
    int unsigned word;
    cfg = reset_cfg();
    for (int unsigned n = 0; n < MaxRows; n++) begin
      cfg.seed[n] = stress_rng.chance(20) ? 32'h0 : stress_rng.next();
    end
    if (stress_rng.chance(40)) begin
      word = stress_rng.below(4);
      cfg.key_mask[32*word+:32] = stress_rng.next() | stress_rng.next();
    end
    if (stress_rng.chance(20)) begin
      cfg.key_mask[63:32] = 32'h0;
    end
    if (stress_rng.chance(5)) begin
      cfg.key_mask = '0;
    end
    cfg.byte_mode = stress_rng.chance(60);
    cfg.threshold = stress_threshold();
    return cfg;
  endfunction

  function automatic logic [15:0] stress_weight();
    int unsigned draw;
    if (stress_saturating) return StressWeightMax;
    draw = stress_feed_rng.below(100);
    case (stress_profile.weight_kind)
      0: return (draw < 10) ? 16'h0 : 16'(1 + stress_feed_rng.below(15));
      1: begin
        if (draw < 10) return 16'h0;
        if (draw < 30) return StressWeightMax;
        return 16'(stress_feed_rng.next());
      end
      default: return (draw < 5) ? 16'h0 : StressWeightMax;
    endcase
  endfunction

  // Hot keys with noise in bits [63:32], which some masks clear
  function automatic logic [127:0] stress_key();
    int unsigned draw;
    logic [127:0] key;
    draw = stress_feed_rng.below(100);
    if (stress_saturating) begin
      if (draw < 95) return stress_hot[0];
      return stress_hot[1+stress_feed_rng.below(StressHotKeys-1)];
    end
    if (draw < stress_profile.hot_percent) begin
      key = stress_hot[stress_feed_rng.below(StressHotKeys)];
      if (stress_feed_rng.chance(30)) key[63:32] = stress_feed_rng.next();
      return key;
    end
    if (draw < stress_profile.hot_percent + stress_profile.uniform_percent) begin
      return stress_feed_rng.key();
    end
    return flow_key(stress_zipf.sample(stress_feed_rng.uniform()), 77);
  endfunction

  function automatic void stress_new_profile();
    stress_profile.hot_percent = stress_rng.below(60);
    stress_profile.uniform_percent = stress_rng.below(100 - stress_profile.hot_percent);
    stress_profile.pair_percent = stress_rng.below(40);
    stress_profile.weight_kind = stress_rng.below(3);
    stress_profile.sparse_gap = 30 + stress_rng.below(66);
    stress_profile.burst_percent = 20 + stress_rng.below(80);
    stress_profile.swap_percent = 1 + stress_rng.below(8);
    u_sink.stall_percent = stress_rng.chance(30) ? 0 : stress_rng.below(70);
    u_mem.set_latency(1 + stress_rng.below(30), 30 + stress_rng.below(170));
    u_mem.set_stalls(stress_rng.below(40), stress_rng.below(40), stress_rng.below(30));
    note($sformatf(
         "stress profile: hot %0d%% uniform %0d%% pairs %0d%% weights %0d gaps %0d%% bursts %0d%% sink stall %0d%%",
         stress_profile.hot_percent,
         stress_profile.uniform_percent,
         stress_profile.pair_percent,
         stress_profile.weight_kind,
         stress_profile.sparse_gap,
         stress_profile.burst_percent,
         u_sink.stall_percent
         ));
  endfunction

  // ------------------------------------------------------------------
  // Background processes
  // ------------------------------------------------------------------

  // Keep the lanes fed, switching each lane between bursts and sparse phases
  task automatic stress_feeder();
    logic [127:0] key;
    forever begin
      @(posedge clk);
      if (!stress_feed_on) continue;
      if (now() >= stress_phase_end) begin
        u_lane0.gap_percent =
            stress_feed_rng.chance(stress_profile.burst_percent) ? 0 : stress_profile.sparse_gap;
        u_lane1.gap_percent =
            stress_feed_rng.chance(stress_profile.burst_percent) ? 0 : stress_profile.sparse_gap;
        stress_phase_end = now() + 20 + stress_feed_rng.below(1500);
      end
      // Refill each lane on its own; a pair goes in when both are low
      while (u_lane0.queued() < StressLaneLowWater ||
             (Lanes > 1 && u_lane1.queued() < StressLaneLowWater)) begin
        if (stress_saturating && stress_saturate_left < Lanes) break;
        key = stress_key();
        if (u_lane0.queued() < StressLaneLowWater) begin
          push(0, key, stress_weight());
          if (Lanes > 1 && u_lane1.queued() < StressLaneLowWater) begin
            push(1, stress_feed_rng.chance(stress_profile.pair_percent) ? key : stress_key(),
                 stress_weight());
            if (stress_saturating) stress_saturate_left--;
          end
        end else begin
          push(1, key, stress_weight());
        end
        if (stress_saturating) stress_saturate_left--;
      end
    end
  endtask

  // Epoch timer requests, placed one cycle ahead of the calibrated marker
  task automatic stress_timer();
    forever begin
      @(posedge clk);
      #(SettleDelay);
      if (!stress_timer_on || in_reset) continue;
      if (cycle + 1 >= stress_timer_due()) begin
        stress_timer_restart = cycle + 1;
        if (drain_active && drain_b + 2 >= ImageBursts) begin
          note("timer request within a few responses of a drain end");
        end
        note("timer request");
        swap_request("timer", 1);
      end
    end
  endtask

  // ------------------------------------------------------------------
  // Software actions
  // ------------------------------------------------------------------

  // Read a register whose value the specification fixes at any time
  task automatic stress_read_fixed();
    int unsigned pick;
    int unsigned n;
    pick = stress_rng.below(10);
    n = stress_rng.below(4);
    case (pick)
      0: expect_reg(RegId, BlockId, "ID");
      1: expect_reg(RegBuild, {16'(BlockVersion), 3'b0, 5'(IndexWidth), 4'(NumRows), 4'(Lanes)},
                    "BUILD");
      2: expect_reg(RegCtrl, 32'(ctrl_q), "CTRL");
      3: expect_reg(RegIntEnable, 32'(int_enable_q), "INT_ENABLE");
      4: expect_reg(RegPeriod, period_q, "PERIOD");
      5: expect_reg(RegThreshold, model.pending.threshold, "THRESHOLD");
      6: expect_reg(RegMode, 32'(model.pending.byte_mode), "MODE");
      7: expect_reg(RegKeyMask0 + 12'(4 * n), model.pending.key_mask[32*n+:32], "KEY_MASK");
      8: expect_reg(RegSeed0 + 12'(4 * n), model.pending.seed[n], "SEED");
      default: begin
        expect_reg(RegDrainBaseLo, {drain_base_q[31:12], 12'h0}, "DRAIN_BASE_LO");
        expect_reg(RegDrainBaseHi, drain_base_q[63:32], "DRAIN_BASE_HI");
      end
    endcase
  endtask

  // Read a register that changes with traffic; only its unused bits are fixed
  task automatic stress_read_moving();
    logic [11:0] addr[9];
    logic [31:0] data;
    int unsigned pick;
    addr = '{
        RegStatus,
        RegIntStatus,
        RegEpoch,
        RegLastEpoch,
        RegUpdates,
        RegStallCycles,
        RegFolds,
        RegReports,
        RegHeldSwaps
    };
    pick = stress_rng.below(9);
    apb_read(addr[pick], data);
    if (addr[pick] == RegStatus && data[31:8] != '0) begin
      fail($sformatf("STATUS reads 0x%08h, bits [31:8] must be 0", data));
    end
    if (addr[pick] == RegIntStatus && data[31:IntBits] != '0) begin
      fail($sformatf("INT_STATUS reads 0x%08h, bits above %0d must be 0", data, IntBits - 1));
    end
  endtask

  task automatic stress_write_pending();
    int unsigned pick;
    int unsigned n;
    pick = stress_rng.below(4);
    n = stress_rng.below(4);
    case (pick)
      0: apb_write(RegThreshold, stress_threshold());
      1: apb_write(RegMode, {31'b0, stress_rng.chance(60)});
      2: apb_write(RegKeyMask0 + 12'(4 * n), stress_rng.chance(50) ? 32'hFFFF_FFFF :
                   stress_rng.next() | stress_rng.next());
      default: apb_write(RegSeed0 + 12'(4 * n), stress_rng.next());
    endcase
  endtask

  // Disable the block for a while. A swap that falls due meanwhile is taken
  // with ready low anyway, so its marker is placed at its drain's first
  // address, and the block stays disabled until no marker is owed.
  task automatic stress_disable_window();
    bit tick;
    longint unsigned limit;
    int unsigned markers_before;
    tick = ctrl_q[CtrlTickEn];
    markers_before = markers_seen;
    set_ctrl(1'b0, 1'b0, tick);
    expect_disabled_marker = 1'b1;
    cycles(stress_rng.below(400));
    if (stress_swap_quiet() && stress_rng.chance(50)) begin
      write_cfg(stress_cfg());
      expect_reg(RegStatus, model.apply_armed ? 32'h10 : 32'h0,
                 "STATUS.APPLY_PENDING after CMD.APPLY while disabled", 32'h10);
    end else if (stress_rng.chance(50) && stress_swap_quiet()) begin
      // Request only with no swap owed or in progress. A marker taken while
      // disabled shows at no port, so a request near it could be held or
      // merged, and the model could not tell which.
      apb_write(RegCmd, 32'(1 << CmdSwap));
    end
    limit = now() + 400000;
    while (marker_watch || held_pending) begin
      @(posedge clk);
      expect_disabled_marker = 1'b1;

      // A marker needs room in the queues, which held reports can fill
      if (u_sink.hold && now() >= stress_hold_until) stress_release_sink();
      if (now() > limit) begin
        fail("stress: a swap owed while disabled never started");
        break;
      end
    end
    expect_disabled_marker = 1'b0;
    set_ctrl(1'b1, 1'b0, tick);
    if (markers_seen != markers_before) begin
      note($sformatf("%0d markers taken while disabled", markers_seen - markers_before));
    end
  endtask

  // Aim CMD.SWAP and a tick edge at one marker cycle, which makes one swap
  task automatic stress_requests_together();
    longint unsigned predicted;
    int unsigned markers_before;
    predicted = now() + 8 + ((cmd_marker_delay > tick_marker_delay) ? cmd_marker_delay :
                                                                      tick_marker_delay);
    markers_before = markers_seen;
    fork
      begin
        while (now() + 2 + cmd_marker_delay < predicted) @(posedge clk);
        apb_write(RegCmd, 32'(1 << CmdSwap));
      end
      begin
        while (now() + 1 + tick_marker_delay < predicted) @(posedge clk);
        tick_pulse(2, 2);
      end
    join
    if (stress_verbose) begin
      note($sformatf("command and tick aimed at cycle %0d, %0d markers since", predicted,
                     markers_seen - markers_before));
    end
  endtask

  // One software action on the register port or the side band
  task automatic stress_register_op(bit swaps_allowed);
    int unsigned draw;
    bit enabled;
    logic [63:0] base;
    enabled = ctrl_enable();
    draw = stress_rng.below(100);
    stress_ops++;

    // Only read while a marker may still wait at the intake
    if (stress_marker_open) begin
      if (draw < 50) stress_read_fixed();
      else stress_read_moving();
      return;
    end
    if (stress_verbose) begin
      note($sformatf("action %0d: draw %0d, CTRL %b, swap busy %0d, watch %0d, held %0d, drain responses %0d",
                     stress_ops, draw, ctrl_q, model.swap_busy, marker_watch, held_pending, drain_b));
    end
    if (draw < 8) begin
      if (swaps_allowed && enabled && draw < stress_profile.swap_percent) begin
        apb_write(RegCmd, 32'(1 << CmdSwap));
      end
    end else if (draw < 13) begin
      if (swaps_allowed && enabled && ctrl_q[CtrlTickEn]) tick_pulse(2 + stress_rng.below(3),
                                                                      2 + stress_rng.below(3));
    end else if (draw < 25) begin
      stress_write_pending();
    end else if (draw < 30) begin
      if (swaps_allowed) begin
        apb_write(RegCmd, stress_rng.chance(50) ? 32'(1 << CmdApply) :
                  32'((1 << CmdApply) | (enabled ? (1 << CmdSwap) : 0)));
      end
    end else if (draw < 42) begin
      stress_read_fixed();
    end else if (draw < 55) begin
      stress_read_moving();
    end else if (draw < 58) begin
      apb_write(RegIntEnable, 32'(stress_rng.next()));
    end else if (draw < 61) begin
      apb_write(RegIntStatus, 32'(stress_rng.next()) &
                32'((1 << IntDrainDone) | (1 << IntDrainErr) | (1 << IntSwap)));
    end else if (draw < 64) begin
      apb_write(stress_rng.chance(50) ? RegUpdates : RegStallCycles, stress_rng.next());
    end else if (draw < 67) begin
      if (stress_swap_quiet() && stress_timer_far()) begin
        base = {stress_rng.chance(50) ? 32'h0 : 32'(stress_rng.below(16)), stress_rng.next()};

        // Sometimes place the image across a 4 GiB line
        if (stress_rng.chance(30)) base[31:0] = 32'hFFFF_F000 - 32'(4096 * stress_rng.below(40));
        apb_write(RegDrainBaseLo, base[31:0]);
        apb_write(RegDrainBaseHi, base[63:32]);
      end
    end else if (draw < 71) begin
      if (stress_swap_quiet() && !u_sink.hold) begin
        u_sink.hold = 1'b1;
        stress_hold_until = now() + 100 + stress_rng.below(StressHoldMax);
      end
    end else if (draw < 75) begin
      if (stress_rng.chance(25)) u_mem.inject_slverr(u_mem.aw_count + stress_rng.below(48));
    end else if (draw < 78) begin
      u_mem.set_latency(1 + stress_rng.below(30), 30 + stress_rng.below(170));
      u_mem.set_stalls(stress_rng.below(40), stress_rng.below(40), stress_rng.below(30));
      u_sink.stall_percent = stress_rng.below(70);
    end else if (draw < 81) begin
      if (swaps_allowed && !stress_timer_on) stress_disable_window();
    end else if (draw < 83) begin
      apb_unmapped(stress_rng.chance(50), stress_rng.chance(50) ? 12'h064 :
                   12'h100 + 12'(4 * stress_rng.below(700)), stress_rng.next());
    end else if (draw < 86) begin
      if (!stress_timer_on) begin
        apb_write(RegPeriod, stress_rng.chance(30) ? stress_rng.next() :
                  PeriodMin + stress_rng.below(PeriodMax - PeriodMin));
        expect_reg(RegPeriod, period_q, "PERIOD after a write");
      end
    end else if (draw < 89) begin
      if (stress_timer_far()) begin
        set_ctrl(ctrl_q[CtrlEnable], ctrl_q[CtrlTimerEn], !ctrl_q[CtrlTickEn]);
      end
    end else if (draw < 92) begin
      if (swaps_allowed && enabled && ctrl_q[CtrlTickEn] && stress_swap_quiet()) begin
        stress_requests_together();
      end
    end else begin
      stress_read_fixed();
    end
  endtask

  // Let the lanes run dry around a timer request, so its marker is found
  // exactly even when the marker that restarted the timer was not
  task automatic stress_timer_quiet();
    longint unsigned target;
    longint unsigned limit;
    stress_feed_on = 1'b0;
    stress_release_sink();
    target = stress_timer_due();
    limit = now() + 400000;
    note($sformatf("quiet for the timer request due at cycle %0d", target));
    do begin
      @(posedge clk);
      if (now() > limit) begin
        fail("stress: the marker before a timer request never settled");
        break;
      end
    end while (stress_marker_open || now() < target + stress_marker_spread + 24);
  endtask

  task automatic stress_release_sink();
    if (u_sink.hold) begin
      u_sink.hold = 1'b0;
      stress_hold_until = 0;
    end
  endtask

  // Traffic for a number of cycles with software actions in between
  task automatic stress_window(longint unsigned length, bit swaps_allowed);
    longint unsigned finish;
    finish = now() + length;
    stress_feed_on = 1'b1;
    while (now() < finish) begin
      if (stress_timer_on && stress_timer_due() < now() + 2500) begin
        stress_timer_quiet();
        stress_feed_on = 1'b1;
      end
      cycles(8 + stress_rng.below(300));
      if (u_sink.hold && now() >= stress_hold_until) stress_release_sink();
      stress_register_op(swaps_allowed);
    end
  endtask

  // Stop traffic, wait for the block to empty and compare every register
  task automatic stress_quiet_check();
    logic [31:0] status;
    bit expected_copy;
    stress_feed_on = 1'b0;
    stress_release_sink();
    settle();
    wait_drain();
    check_counters();
    apb_read(RegStatus, status);
    tb_log::check_register(now(), "STATUS while quiet", status, 32'h40, 32'h4F);
    if (!stress_copy_known) begin
      stress_copy_known = 1'b1;
      stress_copy_bit = status[StatusActiveCopy];
      stress_copy_epoch = model.epoch;
    end else begin
      expected_copy = stress_copy_bit ^ 1'((model.epoch - stress_copy_epoch) % 2);
      if (status[StatusActiveCopy] != expected_copy) begin
        fail($sformatf("STATUS.ACTIVE_COPY is %0d at epoch %0d, expected %0d",
                       status[StatusActiveCopy], model.epoch, expected_copy));
      end
    end
    if (model.violations != 0) begin
      fail($sformatf("model bound checks: %0d violations, first: %s", model.violations,
                     model.first_violation));
      model.violations = 0;
    end

    // Clear counters and interrupt bits now and then while nothing counts
    if (stress_rng.chance(40)) begin
      apb_write(RegUpdates + 12'(4 * stress_rng.below(7)), stress_rng.next());
      apb_write(RegIntStatus, stress_rng.next());
      check_counters();
    end
  endtask

  // ------------------------------------------------------------------
  // Special rounds
  // ------------------------------------------------------------------

  // Find the timer period from two timer markers on a quiet block
  task automatic stress_timer_start();
    int unsigned period;
    longint unsigned previous;
    bit tick;
    stress_feed_on = 1'b0;
    stress_release_sink();
    settle();
    wait_drain();
    period = PeriodMin + stress_rng.below(12000);
    tick = ctrl_q[CtrlTickEn];
    apb_write(RegPeriod, period);
    marker_watch = 1'b1;
    marker_watch_from = now();
    set_ctrl(1'b1, 1'b1, tick);
    wait_marker(3 * period);
    wait_drain();
    previous = last_marker_cycle;
    marker_watch = 1'b1;
    marker_watch_from = previous + period - TimerArmMargin;
    wait_marker(3 * period);
    stress_timer_period = last_marker_cycle - previous;
    stress_timer_restart = last_marker_cycle;
    note($sformatf("timer markers %0d cycles apart at PERIOD %0d", stress_timer_period, period));
    if (stress_timer_period < period || stress_timer_period > period + 16) begin
      fail($sformatf("timer markers %0d cycles apart, PERIOD is %0d", stress_timer_period, period));
    end
    wait_drain();
    stress_timer_on = 1'b1;
  endtask

  task automatic stress_timer_stop();
    while (stress_timer_on && !stress_timer_far()) @(posedge clk);
    set_ctrl(1'b1, 1'b0, ctrl_q[CtrlTickEn]);
    stress_timer_on = 1'b0;
    note("timer stopped");
  endtask

  // One epoch of a hot key at the largest weight, so its counters saturate
  task automatic stress_saturation();
    tuple_t tuple;
    stress_feed_on = 1'b0;
    stress_release_sink();
    settle();
    apb_write(RegMode, 32'h1);
    apb_write(RegThreshold, 32'hFFFF_FFFF);
    apb_write(RegCmd, 32'((1 << CmdSwap) | (1 << CmdApply)));
    wait_marker();
    stress_saturating = 1'b1;
    stress_saturate_left = StressSaturationItems;
    stress_feed_on = 1'b1;
    note($sformatf("saturation epoch %0d: %0d updates, 95%% on one key at weight 65535",
                   model.epoch, StressSaturationItems));
    while (stress_saturate_left >= Lanes || lanes_queued() != 0) begin
      cycles(20 + stress_rng.below(300));
      if (u_sink.hold && now() >= stress_hold_until) stress_release_sink();
      stress_register_op(1'b0);
    end
    stress_saturating = 1'b0;
    stress_feed_on = 1'b0;
    settle();
    tuple = key_tuple(model.cfg, model.mask_key(stress_hot[0]));
    if (model.core.estimate(tuple) != CounterMax) begin
      fail($sformatf("saturation epoch: model estimate %0d, not saturated",
                     model.core.estimate(tuple)));
    end
    check_counters();
  endtask

  // Sample the stall count between edges, for reads while lanes wait
  always @(negedge clk) begin
    if (model != null) stress_stall_sample = model.reg_stall_cycles;
  end

  // Counters while updates wait at a disabled intake. STALL_CYCLES moves, so
  // its read is compared with the count up to the cycle before its access phase.
  task automatic stress_check_counters_waiting();
    logic [31:0] data;
    expect_reg(RegUpdates, model.reg_updates, "UPDATES");
    expect_reg(RegReports, model.reg_reports, "REPORTS");
    expect_reg(RegFilterEvictions, model.reg_evictions, "FILTER_EVICTIONS");
    expect_reg(RegDrainErrors, model.reg_drain_errors, "DRAIN_ERRORS");
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS");
    expect_reg(RegEpoch, model.epoch, "EPOCH");
    expect_reg(RegLastEpoch, last_epoch_q, "LAST_EPOCH");
    expect_reg(RegIntStatus, 32'(int_status_q), "INT_STATUS");
    apb_read(RegStallCycles, data);
    tb_log::check_register(now(), "STALL_CYCLES", data, stress_stall_sample, '1);
  endtask

  // Registers after reset and the clear, before software writes any
  task automatic stress_check_reset_values();
    stress_check_counters_waiting();
    expect_reg(RegCtrl, 0, "CTRL after reset");
    expect_reg(RegIntEnable, 0, "INT_ENABLE after reset");
    expect_reg(RegPeriod, PeriodMin, "PERIOD after reset");
    expect_reg(RegThreshold, 0, "THRESHOLD after reset");
    expect_reg(RegMode, 0, "MODE after reset");
    for (int unsigned n = 0; n < 4; n++) begin
      expect_reg(RegKeyMask0 + 12'(4 * n), 32'hFFFF_FFFF, "KEY_MASK after reset");
      expect_reg(RegSeed0 + 12'(4 * n), 0, "SEED after reset");
    end
    expect_reg(RegDrainBaseLo, 0, "DRAIN_BASE_LO after reset");
    expect_reg(RegDrainBaseHi, 0, "DRAIN_BASE_HI after reset");
    expect_reg(RegStatus, 32'h40, "STATUS after reset and the clear", 32'h7F);
  endtask

  // Reset under traffic or in mid-drain, with every port used in the first cycle after
  task automatic stress_reset(bit mid_drain);
    logic [31:0] data;
    int unsigned stall;
    longint unsigned limit;
    int unsigned responses;
    top_cfg_t cfg;
    stress_feed_on = 1'b1;
    if (mid_drain) begin
      if (stress_swap_quiet()) apb_write(RegCmd, 32'(1 << CmdSwap));
      if (stress_rng.chance(50)) u_mem.inject_slverr(u_mem.aw_count + 2);
      limit = now() + 400000;
      responses = 4 + stress_rng.below(ImageBursts / 2);
      while (!(drain_active && drain_b >= responses) && now() < limit) begin
        cycles(1 + stress_rng.below(64));
      end
      if (!drain_active) fail("stress: no drain running for the reset");
    end else begin
      cycles(stress_rng.below(3000));
      if (stress_rng.chance(50)) begin
        u_sink.hold = 1'b1;
        cycles(stress_rng.below(StressHoldMax));
      end
    end
    stress_timer_on = 1'b0;
    stall = u_sink.stall_percent;
    u_lane0.offer_in_reset = 1'b1;
    u_lane1.offer_in_reset = 1'b1;
    note($sformatf("stress reset %s, %0d updates queued", mid_drain ? "in mid-drain" : "in mid-traffic",
                   lanes_queued()));
    stress_resets++;
    stress_copy_known = 1'b0;
    u_sink.hold = 1'b0;
    u_sink.stall_percent = 0;
    apply_reset(1 + stress_rng.below(ResetCycles));

    // First cycle after reset: a register read, offered updates, a ready sink and a tick edge
    fork
      begin
        apb_read(RegStatus, data);
        if (!data[StatusClearing]) fail("STATUS.CLEARING not set in the first cycle after reset");
      end
      begin
        #(TickSkew);
        epoch_tick = 1'b1;
        cycles(3);
        #(TickSkew);
        epoch_tick = 1'b0;
        cycles(2);
      end
    join
    u_lane0.offer_in_reset = 1'b0;
    u_lane1.offer_in_reset = 1'b0;
    u_sink.stall_percent = stall;

    // Requests during the clear are held and start one swap after it
    if (stress_rng.chance(60)) begin
      set_ctrl(1'b0, 1'b0, 1'b1);
      tick_pulse(2, 2);
      apb_write(RegCmd, 32'(1 << CmdSwap));
      apb_read(RegStatus, data);
      if (data[StatusClearing] && !data[StatusHeld]) begin
        fail("STATUS.HELD not set for a request during the clear");
      end
      if (!data[StatusClearing]) note("clear ended before the held requests were made");
      wait_clear();
      marker_while_disabled();
      wait_drain();
    end else begin
      wait_clear();
      stress_check_reset_values();
    end
    cfg = stress_cfg();
    write_cfg(cfg);
    if (model.apply_armed) fail("CMD.APPLY after the reset did not take effect at once");
    set_ctrl(1'b1, 1'b0, stress_rng.chance(70));
  endtask

  // ------------------------------------------------------------------
  // Test
  // ------------------------------------------------------------------

  task automatic test_stress();
    top_cfg_t cfg;
    int unsigned rounds;
    int unsigned seed;
    int unsigned timer_rounds;
    stress_round_e plan[];
    int unsigned slot;
    string reduced;
    if ($value$plusargs("stress_case=%s", reduced)) begin
      if (reduced == "short_reset") test_stress_short_reset();
      else fail($sformatf("unknown stress case %s", reduced));
      return;
    end
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 16;
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 31;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) begin
      watchdog_limit = 1200000 + 300000 * longint'(rounds);
    end
    stress_rng = new(seed ^ 32'h5EED_0001);
    stress_feed_rng = new(seed ^ 32'h5EED_0002);
    stress_zipf = new(StressZipfFlows, 1.1);
    foreach (stress_hot[k]) stress_hot[k] = stress_rng.key();
    check_first_cycle = 1'b1;
    stress_verbose = $test$plusargs("stress_verbose");

    // Plan the special rounds: one saturation epoch, a timer phase and two resets
    plan = new[rounds];
    foreach (plan[r]) plan[r] = StressNormal;
    if (rounds >= 8) begin
      slot = 1 + stress_rng.below(rounds - 6);
      plan[slot] = StressTimerStart;
      timer_rounds = 2 + stress_rng.below(2);
      plan[slot+timer_rounds] = StressTimerStop;
      for (int unsigned r = 0; r < rounds; r++) begin
        if (plan[r] == StressNormal && (r < slot || r > slot + timer_rounds)) begin
          plan[r] = StressSaturation;
          break;
        end
      end
      for (int unsigned k = 0; k < 2; k++) begin
        for (int unsigned attempt = 0; attempt < 20; attempt++) begin
          slot = 1 + stress_rng.below(rounds - 1);
          if (plan[slot] == StressNormal && (slot == 0 || plan[slot-1] != StressTimerStart)) begin
            plan[slot] = (k == 0) ? StressResetTraffic : StressResetDrain;
            break;
          end
        end
      end
    end
    for (int unsigned r = 0; r < rounds; r++) begin
      if (plan[r] == StressTimerStart) begin
        for (int unsigned q = r + 1; q < rounds && plan[q] != StressTimerStop; q++) begin
          if (plan[q] != StressNormal) plan[q] = StressNormal;
        end
      end
    end

    cfg = stress_cfg();
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_cmd_delay();
    calibrate_tick_delay();
    fork
      stress_feeder();
      stress_timer();
    join_none

    for (int unsigned round = 0; round < rounds; round++) begin
      stress_new_profile();
      note($sformatf("stress round %0d: %s", round, plan[round].name()));
      case (plan[round])
        StressSaturation: stress_saturation();
        StressTimerStart: stress_timer_start();
        StressTimerStop: stress_timer_stop();
        StressResetTraffic: stress_reset(1'b0);
        StressResetDrain: stress_reset(1'b1);
        default: ;
      endcase
      if (stress_timer_on) begin
        stress_window(stress_timer_period / 2 + stress_rng.below(int'(stress_timer_period)), 1'b1);
      end else begin
        stress_window(4000 + stress_rng.below(24000), 1'b1);
      end
      if (!stress_timer_on && (stress_rng.chance(50) || round + 1 == rounds)) begin
        stress_quiet_check();
      end
    end

    // Wind down: no traffic, no timer
    if (stress_timer_on) stress_timer_stop();
    stress_feed_on = 1'b0;
    stress_release_sink();
    settle();
    wait_drain();
    note($sformatf("stress: %0d rounds, %0d software actions, %0d resets", rounds, stress_ops,
                   stress_resets));
  endtask

  // One-cycle reset while updates stream in
  task automatic test_stress_short_reset();
    top_cfg_t cfg;
    int unsigned length;
    int unsigned offer;
    if (!$value$plusargs("reset_cycles=%d", length)) length = 1;
    if (!$value$plusargs("offer_in_reset=%d", offer)) offer = 0;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    set_gaps(0, 0);
    for (int unsigned n = 0; n < 2000; n++) push(n % Lanes, rng.key(), 16'h1);
    cycles(200);
    u_lane0.offer_in_reset = offer;
    u_lane1.offer_in_reset = offer;
    note($sformatf("reset of %0d cycles in mid-traffic", length));
    apply_reset(length);
    wait_clear();
    write_cfg(cfg);
    set_ctrl(1'b1);
    settle();
  endtask

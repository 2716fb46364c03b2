  // Reset, drain and stream rule tests

  localparam real RsShortLead = 0.3;
  localparam real RsCycleLead = Period - TickSkew;
  localparam int unsigned RsStallCycles = 8;
  localparam logic [1:0] RsRespExOkay = 2'b01;
  localparam logic [1:0] RsRespSlvErr = 2'b10;
  localparam logic [1:0] RsRespDecErr = 2'b11;

  bit              rs_async_check = 1'b0;
  int unsigned     rs_async_checks = 0;
  bit              rs_ready_seen = 1'b0;
  longint unsigned rs_first_ready = 0;

  function automatic bit resets_test(string name);
    return name inside {
        "rst_traffic_pulses", "rst_drain_points", "rst_clear_restart", "axi_backpressure",
        "axi_responses", "axi_zero_regions", "upd_fold_saturation", "upd_marker_fold",
        "axis_rules", "axi_aw_waits_for_w", "rst_tick_levels", "reset_hold"
    };
  endfunction

  // Read data is 0 outside the access phase of a read, in reset too
  function automatic void rs_outputs_low(string where);
    if (s_tready !== '0 || m_tvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
        bready !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0) begin
      fail($sformatf(
           "%s: tready %b m_tvalid %b awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
           where, s_tready, m_tvalid, awvalid, wvalid, bready, pready, pslverr, irq));
    end
    if (!(psel && penable && !pwrite) && prdata !== '0) begin
      fail($sformatf("%s: prdata_o 0x%h outside a read", where, prdata));
    end
  endfunction

  // Check the outputs right after reset falls, before any clock edge, and at
  // every falling edge while it stays low
  always @(negedge rst_n) begin
    if (rs_async_check) begin
      #(0.05);
      rs_async_checks++;
      rs_outputs_low("outputs not low right after rst_ni fell");
    end
  end

  always @(negedge clk) begin
    if (rs_async_check && rst_n === 1'b0) begin
      rs_outputs_low("outputs not low in reset");
    end
  end

  // Record the first cycle with s_axis_tready_o high after each reset
  always @(posedge clk) begin
    if (!rst_n) begin
      rs_ready_seen = 1'b0;
    end else if (lane_ready && !rs_ready_seen) begin
      rs_ready_seen  = 1'b1;
      rs_first_ready = now();
    end
  end

  // Drop reset a lead time before the next clock edge and release it right
  // after the edge that ends it. Edges 0 makes a pulse shorter than a cycle
  // that spans one edge. Call it just after an edge.
  task automatic rs_reset_pulse(int unsigned edges);
    real lead;
    lead = (edges == 0) ? RsShortLead : RsCycleLead;
    note($sformatf("reset low across %0d clock edge(s), %0.2f ns before the first",
                   (edges == 0) ? 1 : edges, lead));
    #(Period - lead - SettleDelay);
    rst_n = 1'b0;
    repeat ((edges == 0) ? 1 : edges) @(posedge clk);
    #(SettleDelay);
    rst_n = 1'b1;
  endtask

  // Use every port in the first cycle after reset: a register access, offered
  // updates, a ready report sink and a tick edge with the tick disabled
  task automatic rs_first_cycle(bit enable);
    logic [31:0] data;
    fork
      begin
        if (enable) begin
          set_ctrl(1'b1);
        end else begin
          apb_read(RegStatus, data);
          if (!data[StatusClearing]) fail("STATUS.CLEARING not set in the first cycle after reset");
        end
      end
      begin
        #(TickSkew);
        epoch_tick = 1'b1;
        cycles(3);
        #(TickSkew);
        epoch_tick = 1'b0;
      end
    join
  endtask

  // Wait for the clear; s_axis_tready_o must stay low while STATUS.CLEARING reads 1
  task automatic rs_wait_clear(output longint unsigned clear_cycles);
    logic [31:0] status;
    longint unsigned start;
    longint unsigned last_clearing;
    start = now();
    last_clearing = 0;
    do begin
      apb_read(RegStatus, status);
      if (status[StatusClearing]) last_clearing = apb_done_cycle;
      if (now() - start > ClearLimit) begin
        fail("STATUS.CLEARING did not fall");
        break;
      end
    end while (status[StatusClearing]);
    clear_done = 1'b1;
    clear_cycles = now() - start;
    if (rs_ready_seen && rs_first_ready <= last_clearing) begin
      fail($sformatf("s_axis_tready_o high at cycle %0d, STATUS.CLEARING still 1 at cycle %0d",
                     rs_first_ready, last_clearing));
    end
    note($sformatf("clear done about %0d cycles after reset", clear_cycles));
  endtask

  // Every register at its reset value, the counters as the model has them
  task automatic rs_check_reset_values(bit enabled);
    expect_reg(RegCtrl, {31'b0, enabled}, "CTRL after reset");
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
    expect_reg(RegStatus, 32'h0, "STATUS after reset and the clear", 32'h3E);
    expect_reg(RegReports, 0, "REPORTS after reset");
    expect_reg(RegFilterEvictions, 0, "FILTER_EVICTIONS after reset");
    expect_reg(RegDrainErrors, 0, "DRAIN_ERRORS after reset");
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after reset");
    expect_reg(RegEpoch, 0, "EPOCH after reset");
    expect_reg(RegLastEpoch, 0, "LAST_EPOCH after reset");
    expect_reg(RegDrainErrAddrLo, 0, "DRAIN_ERR_ADDR_LO after reset");
    expect_reg(RegDrainErrAddrHi, 0, "DRAIN_ERR_ADDR_HI after reset");
    expect_reg(RegIntStatus, 32'(int_status_q), "INT_STATUS after reset");
    rs_expect_counting(RegUpdates, "UPDATES after reset");
    rs_expect_counting(RegStallCycles, "STALL_CYCLES after reset");
  endtask

  // A counter that may count while it is read lies between the model's
  // values before and after the read
  task automatic rs_expect_counting(logic [11:0] addr, string name);
    logic [31:0] data;
    int unsigned count_low;
    int unsigned count_high;
    count_low = (addr == RegUpdates) ? model.reg_updates : model.reg_stall_cycles;
    apb_read(addr, data);
    count_high = (addr == RegUpdates) ? model.reg_updates : model.reg_stall_cycles;
    if (data < count_low || data > count_high) begin
      fail($sformatf("%s reads %0d, expected %0d to %0d", name, data, count_low, count_high));
    end
  endtask

  // Reset, use the ports in the first cycle, clear, check and enable again
  task automatic rs_reset_restart(int unsigned edges, top_cfg_t cfg, bit enable_first = 1'b0);
    longint unsigned clear_cycles;
    u_lane0.offer_in_reset = 1'b1;
    u_lane1.offer_in_reset = 1'b1;
    rs_reset_pulse(edges);
    rs_first_cycle(enable_first);
    u_lane0.offer_in_reset = 1'b0;
    u_lane1.offer_in_reset = 1'b0;
    u_mem.set_latency(1, 40);
    u_mem.set_stalls(10, 10, 5);
    u_mem.aw_wait_each = 1'b0;
    u_mem.w_wait_each = 1'b0;
    rs_wait_clear(clear_cycles);
    rs_check_reset_values(enable_first);
    if (u_mem.aw_since_reset != 0 || u_mem.w_since_reset != 0) begin
      fail($sformatf("%0d addresses and %0d beats after reset with no swap", u_mem.aw_since_reset,
                     u_mem.w_since_reset));
    end
    write_cfg(cfg);
    set_ctrl(1'b1);
  endtask

  // The last drain wrote exactly the data of its addresses
  function automatic void rs_check_beats(string label);
    if (!u_mem.data_matches_addresses()) begin
      fail($sformatf("%s: %0d beats for %0d addresses since reset", label, u_mem.w_since_reset,
                     u_mem.aw_since_reset));
    end
  endfunction

  task automatic rs_traffic(int unsigned count, int unsigned flows, int unsigned salt,
                            bit large_weights);
    for (int unsigned n = 0; n < count; n++) begin
      push(rng.below(Lanes), flow_key(rng.below(flows), salt),
           large_weights ? 16'(rng.next()) : 16'(1 + rng.below(8)));
    end
  endtask

  // Wait until a condition has held for some cycles, sampled after the monitor
  task automatic rs_wait_stalled(string what, int unsigned kind, int unsigned hold_cycles,
                                 longint unsigned limit = 200000);
    int unsigned run;
    longint unsigned start;
    bit condition;
    run = 0;
    start = now();
    while (run < hold_cycles) begin
      @(posedge clk);
      after_monitor();
      case (kind)
        0: condition = awvalid && !awready;
        1: condition = wvalid && !wready;
        2: condition = m_tvalid && !m_tready && s_tvalid != '0 && !lane_ready;
        default: condition = u_mem.outstanding == 8;
      endcase
      run = condition ? run + 1 : 0;
      if (now() - start > limit) begin
        fail($sformatf("%s never held for %0d cycles", what, hold_cycles));
        return;
      end
    end
    note($sformatf("%s for %0d cycles", what, hold_cycles));
  endtask

  // ------------------------------------------------------------------
  // Reset alone in mid-traffic, under report backpressure and in a drain
  // ------------------------------------------------------------------

  task automatic test_rst_traffic_pulses();
    top_cfg_t cfg;
    int unsigned phase;
    int unsigned edges;
    longint unsigned bursts;
    rs_async_check = 1'b1;
    check_first_cycle = 1'b1;
    cfg = random_cfg(3, 1'b1);
    start(cfg);
    calibrate_cmd_delay();
    for (int unsigned round = 0; round < 8; round++) begin
      phase = round % 4;
      edges = (round + round / 4) % 4;
      apb_write(RegIntEnable, 32'h1F);
      apb_write(RegDrainBaseHi, rng.next());
      apb_write(RegPeriod, PeriodMin + rng.below(1000));
      set_gaps(rng.below(40), rng.below(40));
      u_sink.stall_percent = rng.below(40);
      rs_traffic(3000 + rng.below(3000), 600, round, 1'b1);
      case (phase)
        0: begin
          note("reset in mid-traffic");
          cycles(300 + rng.below(1500));
        end
        1: begin
          note("reset while reports are held and the intake stalls");
          cycles(200 + rng.below(400));
          u_sink.hold = 1'b1;
          rs_wait_stalled("report held and a valid lane not ready", 2, 20);
        end
        2: begin
          note("reset in a drain with traffic");
          cycles(500);
          rs_traffic(20000, 600, 50 + round, 1'b1);
          bursts = u_mem.aw_count + 8 + rng.below(ImageBursts / 2);
          apb_write(RegCmd, 32'(1 << CmdSwap));
          wait_marker();
          while (u_mem.aw_count < bursts) @(posedge clk);
          after_monitor();
        end
        default: begin
          note("reset with a pending configuration and a held swap");
          apb_write(RegCmd, 32'(1 << CmdSwap));
          wait_marker();
          apb_write(RegCmd, 32'(1 << CmdSwap));
          apb_write(RegThreshold, 32'd9);
          apb_write(RegCmd, 32'(1 << CmdApply));
          expect_reg(RegStatus, 32'h18, "STATUS.HELD and APPLY_PENDING before the reset", 32'h18);
        end
      endcase
      if (lanes_queued() == 0) fail("traffic had stopped before the reset");
      u_sink.stall_percent = 0;
      u_sink.hold = 1'b0;
      rs_reset_restart(edges, cfg, phase == 3);
      u_sink.stall_percent = rng.below(30);
      settle();
      check_counters();
      swap_and_drain();
      rs_check_beats("drain after reset");
    end
    note($sformatf("%0d checks of the outputs right after rst_ni fell", rs_async_checks));
  endtask

  // Reset at given points of a drain: address stalled, data stalled in mid-burst,
  // eight bursts waiting for responses, a held swap after an error, and the
  // cycle after the last response with a held swap about to start
  task automatic test_rst_drain_points();
    top_cfg_t cfg;
    longint unsigned first;
    int unsigned drains_before;
    int unsigned edges[5];
    rs_async_check = 1'b1;
    check_first_cycle = 1'b1;
    edges = '{1, 0, 2, 3, 0};
    cfg = random_cfg(40, 1'b0);
    start(cfg);
    calibrate_cmd_delay();
    for (int unsigned point = 0; point < 5; point++) begin
      apb_write(RegDrainBaseHi, rng.next());
      apb_write(RegDrainBaseLo, rng.next());
      apb_write(RegIntEnable, 32'h1F);
      set_gaps(20, 40);
      rs_traffic(4000, 2000, 100 + point, 1'b0);
      cycles(1200);
      u_mem.set_latency(20, 80);
      u_mem.set_stalls(10, 10, 5);
      if (point == 2) u_mem.set_latency(1000000, 1000000);
      first = u_mem.aw_count;
      u_mem.inject_slverr(first + 3);
      rs_traffic(20000, 2000, 200 + point, 1'b0);
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      case (point)
        0: begin
          while (u_mem.aw_count < first + 5) @(posedge clk);
          u_mem.set_stalls(100, 10, 5);
          rs_wait_stalled("awvalid without awready", 0, RsStallCycles);
        end
        1: begin
          while (!(u_mem.aw_count > first + 6 && u_mem.beats_in_burst == 7)) @(posedge clk);
          u_mem.set_stalls(10, 100, 5);
          rs_wait_stalled("wvalid without wready in mid-burst", 1, RsStallCycles);
        end
        2: rs_wait_stalled("eight bursts outstanding", 3, 20);
        3: begin
          while (u_mem.b_count < first + 10) @(posedge clk);
          apb_write(RegCmd, 32'(1 << CmdSwap));
          expect_reg(RegStatus, 32'h0E, "STATUS.SWAP_BUSY, DRAINING and HELD", 32'h0E);
          expect_reg(RegIntStatus, 32'h0A, "INT_STATUS.DRAIN_ERR and SWAP_HELD", 32'h0A);
          after_monitor();
        end
        default: begin
          drains_before = drains_done;
          while (u_mem.b_count < first + 10) @(posedge clk);
          apb_write(RegCmd, 32'(1 << CmdSwap));
          while (drains_done == drains_before) begin
            @(posedge clk);
            after_monitor();
          end
          note("last write response taken, reset before the held swap starts");
        end
      endcase
      rs_reset_restart(edges[point], cfg);
      settle();
      check_counters();
      swap_and_drain();
      rs_check_beats("drain after reset");
      check_counters();
    end
  endtask

  // Resets during the clear, the block enabled in the first cycle after each
  task automatic test_rst_clear_restart();
    top_cfg_t cfg;
    longint unsigned clear_cycles;
    longint unsigned first_clear;
    int unsigned offsets[4];
    rs_async_check = 1'b1;
    check_first_cycle = 1'b1;
    cfg = random_cfg(6, 1'b1);
    start(cfg);
    calibrate_cmd_delay();

    // Both copies hold counts: one epoch draining, the next counting
    set_gaps(10, 10);
    rs_traffic(4000, 3000, 1, 1'b1);
    settle();
    u_mem.set_latency(100, 200);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    rs_traffic(3000, 3000, 2, 1'b1);
    cycles(2000);
    rs_reset_pulse(1);

    // Measure one clear with the block enabled in its first cycle
    u_lane0.offer_in_reset = 1'b1;
    u_lane1.offer_in_reset = 1'b1;
    rs_first_cycle(1'b1);
    rs_wait_clear(first_clear);
    rs_traffic(500, 100, 3, 1'b1);
    cycles(100);

    // Reset again early, in the middle and near the end of the clear
    offsets = '{2, first_clear / 2, (first_clear > 12) ? first_clear - 12 : 1, 0};
    for (int unsigned k = 0; k < 4; k++) begin
      rs_reset_pulse(k % 2);
      rs_first_cycle(1'b1);
      if (offsets[k] != 0) begin
        cycles(offsets[k]);
        if (k == 1) begin
          apb_write(RegCmd, 32'(1 << CmdSwap));
          expect_reg(RegStatus, 32'h09, "STATUS.CLEARING and HELD", 32'h09);
        end
        note($sformatf("reset %0d cycles into the clear", offsets[k]));
        after_monitor();
        rs_reset_pulse((k % 2) + 1);
        rs_first_cycle(1'b1);
      end
      rs_wait_clear(clear_cycles);
      expect_reg(RegEpoch, 0, "EPOCH after resets in the clear");
      expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after resets in the clear");
      expect_reg(RegStatus, 32'h0, "STATUS after resets in the clear", 32'h3E);
      rs_expect_counting(RegUpdates, "UPDATES after resets in the clear");
      rs_expect_counting(RegStallCycles, "STALL_CYCLES after resets in the clear");
      u_lane0.offer_in_reset = 1'b0;
      u_lane1.offer_in_reset = 1'b0;
      write_cfg(cfg, 1'b0);
      apb_write(RegCmd, 32'(1 << CmdApply));
      rs_traffic(3000, 3000, 10 + k, 1'b1);
      settle();
      check_counters();
      swap_and_drain();
      rs_check_beats("drain after resets in the clear");
      rs_traffic(2000, 3000, 20 + k, 1'b1);
      cycles(300 + rng.below(300));
      u_lane0.offer_in_reset = 1'b1;
      u_lane1.offer_in_reset = 1'b1;
    end
    u_lane0.offer_in_reset = 1'b0;
    u_lane1.offer_in_reset = 1'b0;
    settle();
  endtask

  // No swap may follow from a tick that is already high when CTRL.TICK_EN is
  // set or when reset ends; the next rising edge makes exactly one swap
  task automatic rs_expect_no_swap(string label, int unsigned epoch, int unsigned markers_before);
    cycles(300);
    expect_reg(RegEpoch, epoch, {"EPOCH ", label});
    expect_reg(RegHeldSwaps, model.reg_held_swaps, {"HELD_SWAPS ", label});
    expect_reg(RegStatus, 32'h0, {"STATUS.SWAP_BUSY and HELD ", label}, 32'h0A);
    if (markers_seen != markers_before) fail({"marker seen ", label});
  endtask

  task automatic rs_tick_edge_swap(string label);
    int unsigned markers_before;
    markers_before = markers_seen;
    #(TickSkew);
    epoch_tick = 1'b0;
    cycles(4);
    tick_pulse();
    wait_marker();
    wait_drain();
    if (markers_seen != markers_before + 1) fail({"no single swap from a rising tick ", label});
  endtask

  // Reset with the tick high across it or rising in it, CTRL.TICK_EN set in the
  // first cycle after it and the block disabled, so that a swap it should not
  // make only drains an empty copy. A second reset with the tick low then
  // brings the block back in step with the model.
  task automatic rs_tick_reset(bit rise_in_reset, top_cfg_t cfg);
    longint unsigned clear_cycles;
    string label;
    label = rise_in_reset ? "with the tick risen in reset" : "with the tick high across reset";
    note({"reset ", label, ", CTRL.TICK_EN set in the first cycle after it"});
    #(TickSkew);
    epoch_tick = !rise_in_reset;
    cycles(10);
    after_monitor();
    fork
      rs_reset_pulse(4);
      begin
        cycles(2);
        #(TickSkew);
        epoch_tick = 1'b1;
      end
    join
    set_ctrl(1'b0, 1'b0, 1'b1);
    rs_wait_clear(clear_cycles);
    rs_expect_no_swap(label, 0, markers_seen);
    if (u_mem.aw_since_reset != 0) fail({"drain after reset ", label});

    // Let a drain that should not run end, then reset with the tick low
    cycles(2 * DrainCycleLimit);
    #(TickSkew);
    epoch_tick = 1'b0;
    cycles(4);
    after_monitor();
    rs_reset_pulse(1);
    rs_wait_clear(clear_cycles);
    write_cfg(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    rs_traffic(1000, 300, 4, 1'b0);
    rs_tick_edge_swap({"after a reset ", label});
  endtask

  task automatic test_rst_tick_levels();
    top_cfg_t cfg;
    rs_async_check = 1'b1;
    check_first_cycle = 1'b1;
    cfg = random_cfg(5, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_tick_delay();
    set_ctrl(1'b1);
    set_gaps(30, 30);
    rs_traffic(2000, 300, 1, 1'b0);

    note("tick rises while CTRL.TICK_EN is 0, which is then set");
    #(TickSkew);
    epoch_tick = 1'b1;
    cycles(10);
    set_ctrl(1'b1, 1'b0, 1'b1);
    rs_expect_no_swap("after CTRL.TICK_EN was set with the tick high", model.epoch, markers_seen);
    rs_tick_edge_swap("after CTRL.TICK_EN was set");
    settle();

    rs_tick_reset(1'b0, cfg);
    settle();
    rs_tick_reset(1'b1, cfg);
    #(TickSkew);
    epoch_tick = 1'b0;
    settle();
  endtask

  // ------------------------------------------------------------------
  // Reset held with the clock running
  // ------------------------------------------------------------------

  localparam int unsigned RhPowerUpEdges = 400;
  localparam int unsigned RhTrafficEdges = 300;
  localparam int unsigned RhBusyEdges = 300;
  localparam int unsigned RhBusyQuietEdges = 4;
  localparam int unsigned RhBusyTransfers = 12;

  typedef struct {
    longint unsigned ram_reads;
    longint unsigned ram_writes;
    longint unsigned ram_clears;
    longint unsigned pipe_enables;
    longint unsigned gate_enables;
  } rh_counts_t;

  bit rh_window = 1'b0;
  longint unsigned rh_window_edges = 0;
  rh_counts_t rh_at_assert;
  rh_counts_t rh_at_release;

  // Count the edges that the probes see while rst_ni is held low
  always @(posedge clk) begin
    if (rh_window) rh_window_edges++;
  end

  // Take the enable counts of every probe at once
  function automatic rh_counts_t rh_counts();
    rh_counts_t counts;
    counts.ram_reads = tcms_enable_probe_pkg::ram_reads;
    counts.ram_writes = tcms_enable_probe_pkg::ram_writes;
    counts.ram_clears = tcms_enable_probe_pkg::ram_clears;
    counts.pipe_enables = tcms_enable_probe_pkg::pipe_enables;
    counts.gate_enables = tcms_enable_probe_pkg::gate_enables;
    return counts;
  endfunction

  // Drop rst_ni away from a clock edge and note the counts. Call it just
  // after an edge, or at time 0 for a reset from power-up. The probes count
  // on the edge itself, so the counts between here and the release are
  // exactly those of the edges with rst_ni low.
  task automatic rh_reset_begin(string label);
    note($sformatf("reset held %s", label));
    #(TickSkew);
    rh_at_assert = rh_counts();
    rh_window_edges = 0;
    rh_window = 1'b1;
    rst_n = 1'b0;
  endtask

  // Release rst_ni right after the last edge of the hold and check the window
  task automatic rh_reset_end(string label);
    #(SettleDelay);
    rh_at_release = rh_counts();
    rh_window = 1'b0;
    rst_n = 1'b1;
    rh_check_window(label);
  endtask

  function automatic void rh_check_window(string label);
    rh_counts_t in_reset;
    longint unsigned total;
    real edges;
    in_reset.ram_reads = rh_at_release.ram_reads - rh_at_assert.ram_reads;
    in_reset.ram_writes = rh_at_release.ram_writes - rh_at_assert.ram_writes;
    in_reset.ram_clears = rh_at_release.ram_clears - rh_at_assert.ram_clears;
    in_reset.pipe_enables = rh_at_release.pipe_enables - rh_at_assert.pipe_enables;
    in_reset.gate_enables = rh_at_release.gate_enables - rh_at_assert.gate_enables;
    total = in_reset.ram_reads + in_reset.ram_writes + in_reset.ram_clears +
        in_reset.pipe_enables + in_reset.gate_enables;
    edges = (rh_window_edges == 0) ? 1.0 : real'(rh_window_edges);
    note($sformatf(
         "%s: %0d edges with rst_ni low, %0d RAM reads, %0d RAM writes, %0d RAM clears, %0d pipeline register enables, %0d clock-gate enables over %0d gates, limit 0",
         label,
         rh_window_edges,
         in_reset.ram_reads,
         in_reset.ram_writes,
         in_reset.ram_clears,
         in_reset.pipe_enables,
         in_reset.gate_enables,
         tcms_enable_probe_pkg::gate_probes
         ));
    if (rh_window_edges == 0) fail($sformatf("%s: no clock edge while rst_ni was low", label));
    if (tcms_enable_probe_pkg::gate_probes == 0) fail("no clock-gate probe is bound");
    if (total == 0) return;
    fail($sformatf(
         "%s: %0d enables on %0d edges with rst_ni low, per edge %0.1f RAM reads, %0.1f RAM writes, %0.1f RAM clears, %0.1f pipeline register enables, %0.1f clock-gate enables",
         label,
         total,
         rh_window_edges,
         real'(in_reset.ram_reads) / edges,
         real'(in_reset.ram_writes) / edges,
         real'(in_reset.ram_clears) / edges,
         real'(in_reset.pipe_enables) / edges,
         real'(in_reset.gate_enables) / edges
         ));
  endfunction

  // Read STATUS in the first cycle after the release, then wait for the clear,
  // which the RAM wrappers must show as clears
  task automatic rh_after_release(string label);
    logic [31:0] status;
    longint unsigned clear_cycles;
    longint unsigned clears;
    apb_read(RegStatus, status);
    if (!status[StatusClearing]) begin
      fail($sformatf("%s: STATUS.CLEARING 0 in the first read after the release", label));
    end
    rs_wait_clear(clear_cycles);
    clears = tcms_enable_probe_pkg::ram_clears - rh_at_release.ram_clears;
    note($sformatf("%s: %0d RAM clears after the release, STATUS.CLEARING 0 after about %0d cycles, limit %0d",
                   label, clears, clear_cycles, ClearLimit));
    if (clears == 0) fail($sformatf("%s: no RAM clear after the release", label));
    if (u_mem.aw_since_reset != 0 || u_mem.w_since_reset != 0) begin
      fail($sformatf("%s: %0d addresses and %0d beats after reset with no swap", label,
                     u_mem.aw_since_reset, u_mem.w_since_reset));
    end
  endtask

  // Configure, enable and check the traffic that follows against the model
  task automatic rh_traffic_check(top_cfg_t cfg, string label, int unsigned salt);
    write_cfg(cfg);
    if (model.apply_armed) fail("CMD.APPLY while disabled and empty did not take effect at once");
    set_ctrl(1'b1);
    set_gaps(20, 20);
    for (int unsigned n = 0; n < 4000; n++) begin
      push(n % Lanes, flow_key(rng.below(1500), salt), 16'h1);
    end
    settle();
    check_counters();
    swap_and_drain();
    rs_check_beats(label);
  endtask

  // Reset from power-up with every valid input low and the sink not ready
  task automatic rh_power_up(top_cfg_t cfg);
    u_sink.hold = 1'b1;
    rh_reset_begin("from power-up with every valid, select and tick input low");
    cycles(RhPowerUpEdges);
    u_sink.hold = 1'b0;
    rh_reset_end("reset from power-up");
    rh_after_release("reset from power-up");
    rh_traffic_check(cfg, "drain after the reset from power-up", 71);
  endtask

  // Reset with traffic on every lane, a drain running and reports held
  task automatic rh_mid_traffic(top_cfg_t cfg);
    longint unsigned first;
    set_gaps(10, 10);
    u_sink.stall_percent = 20;
    u_mem.set_latency(20, 80);
    u_mem.set_stalls(10, 10, 5);
    for (int unsigned n = 0; n < 16000; n++) begin
      push(n % Lanes, flow_key(rng.below(4000), 72), 16'h1);
    end
    cycles(800);
    first = u_mem.aw_count;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    while (u_mem.aw_count < first + 16) @(posedge clk);
    u_sink.hold = 1'b1;
    rs_wait_stalled("report held and a valid lane not ready", 2, 20);
    if (!drain_active) fail("the drain had ended before the reset");
    if (model.expected_reports.size() == 0) fail("no report was queued before the reset");
    if (lanes_queued() == 0) fail("traffic had stopped before the reset");
    note($sformatf("before the reset: %0d of %0d bursts issued, %0d reports waiting, %0d updates queued",
                   u_mem.aw_count - first, ImageBursts, model.expected_reports.size(),
                   lanes_queued()));
    rh_reset_begin("in mid-traffic, in a drain, with reports queued");
    cycles(RhTrafficEdges);
    u_sink.hold = 1'b0;
    u_sink.stall_percent = 0;
    rh_reset_end("reset in mid-traffic");
    rh_after_release("reset in mid-traffic");
    rh_traffic_check(cfg, "drain after the reset in mid-traffic", 73);
  endtask

  // A register transfer that a busy system might make: writes that would
  // enable, swap and reconfigure, reads and a read-clear counter
  function automatic void rh_busy_transfer(int unsigned index, output bit write,
                                           output logic [11:0] addr, output logic [31:0] data);
    write = 1'b1;
    data  = '0;
    case (index % RhBusyTransfers)
      0: begin
        addr = RegCtrl;
        data = 32'h7;
      end
      1: begin
        addr = RegCmd;
        data = 32'((1 << CmdSwap) | (1 << CmdApply));
      end
      2: begin
        addr = RegThreshold;
        data = 32'd1;
      end
      3: begin
        addr = RegMode;
        data = 32'd1;
      end
      4: begin
        addr = RegIntEnable;
        data = 32'h1F;
      end
      5: begin
        addr = RegPeriod;
        data = PeriodMax;
      end
      6: begin
        addr = RegKeyMask0;
        data = 32'h0;
      end
      7: begin
        addr = RegSeed0;
        data = 32'h1234_5678;
      end
      8: begin
        addr = RegDrainBaseLo;
        data = 32'hFFFF_F000;
      end
      9: begin
        addr = RegUpdates;
        data = 32'h0;
      end
      10: begin
        write = 1'b0;
        addr  = RegStatus;
      end
      default: begin
        write = 1'b0;
        addr  = RegEpoch;
      end
    endcase
  endfunction

  // Every port busy while reset is held. The APB signals are driven
  // here because the APB master waits for pready, which stays low in reset.
  task automatic rh_busy_ports(top_cfg_t cfg);
    int unsigned phase;
    int unsigned transfer;
    int unsigned offered;
    int unsigned accesses;
    int unsigned tick_edges;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    set_gaps(0, 0);
    u_sink.stall_percent = 0;
    u_sink.hold = 1'b0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      for (int unsigned n = 0; n < 3000; n++) push(l, flow_key(rng.below(2000), 74), 16'h1);
    end
    u_lane0.offer_in_reset = 1'b1;
    u_lane1.offer_in_reset = 1'b1;
    cycles(200);
    if (lanes_queued() == 0) fail("traffic had stopped before the reset");
    rh_reset_begin("with every port busy");
    phase = 0;
    transfer = 0;
    offered = 0;
    accesses = 0;
    tick_edges = 0;
    for (int unsigned k = 0; k < RhBusyEdges; k++) begin
      // Drive the next cycle: setup, access, one wait, then the next setup
      if (k + RhBusyQuietEdges >= RhBusyEdges) begin
        u_apb.psel_o = 1'b0;
        u_apb.penable_o = 1'b0;
        epoch_tick = 1'b0;
      end else begin
        case (phase)
          0: begin
            rh_busy_transfer(transfer, write, addr, data);
            u_apb.psel_o = 1'b1;
            u_apb.penable_o = 1'b0;
            u_apb.pwrite_o = write;
            u_apb.paddr_o = addr;
            u_apb.pwdata_o = write ? data : rng.next();
            u_apb.pstrb_o = 4'hF;
            u_apb.pprot_o = '0;
            transfer++;
          end
          default: u_apb.penable_o = 1'b1;
        endcase
        phase = (phase + 1) % 3;
        if (k % 3 == 0) begin
          epoch_tick = !epoch_tick;
          if (epoch_tick) tick_edges++;
        end
      end
      @(posedge clk);
      #(SettleDelay);

      // Check what the block and the other models showed at that edge
      if (s_tvalid != '0) offered++;
      if (psel && penable) accesses++;
      if (s_tready !== '0) fail("s_axis_tready_o high in reset");
      if (pready !== 1'b0) fail("pready_o high in reset");
      if (m_tready !== 1'b1 || awready !== 1'b1 || wready !== 1'b1 || bvalid !== 1'b0) begin
        fail($sformatf("busy stimulus not held: m_axis_tready_i %b awready %b wready %b bvalid %b",
                       m_tready, awready, wready, bvalid));
      end
    end
    rh_reset_end("reset with every port busy");
    note($sformatf(
         "in reset: %0d edges with an update offered, %0d APB access phases of %0d transfers, %0d tick edges, none accepted",
         offered, accesses, transfer, tick_edges));
    if (offered == 0 || accesses == 0 || tick_edges == 0) fail("busy stimulus not applied in reset");
    rh_after_release("reset with every port busy");
    rs_check_reset_values(1'b0);
    u_lane0.offer_in_reset = 1'b0;
    u_lane1.offer_in_reset = 1'b0;
    rh_traffic_check(cfg, "drain after the reset with every port busy", 75);
  endtask

  task automatic test_reset_hold();
    top_cfg_t cfg;
    rs_async_check = 1'b1;
    check_first_cycle = 1'b1;
    cfg = random_cfg(3, 1'b0);
    rh_power_up(cfg);
    rh_mid_traffic(cfg);
    rh_busy_ports(cfg);
  endtask

  // ------------------------------------------------------------------
  // Drain over AXI4
  // ------------------------------------------------------------------

  // Drain under traffic and check that every beat of every address arrived
  task automatic rs_drain_round(string label, int unsigned updates);
    note(label);
    set_gaps(30, 30);
    rs_traffic(updates, 4000, updates, 1'b0);
    settle();
    check_counters();
    swap_and_drain();
    rs_check_beats(label);
    check_counters();
  endtask

  task automatic test_axi_backpressure();
    top_cfg_t cfg;
    logic [63:0] base;
    longint unsigned first;
    cfg = random_cfg(0, 1'b0);
    start(cfg);

    // Every address and every beat waits one cycle, image across 4 GiB
    u_mem.set_latency(1, 1);
    u_mem.set_stalls(0, 0, 0);
    u_mem.aw_wait_each = 1'b1;
    u_mem.w_wait_each = 1'b1;
    apb_write(RegDrainBaseHi, 32'h0000_0001);
    apb_write(RegDrainBaseLo, 32'hFFFF_F000);
    rs_drain_round("each address and beat waits a cycle, image across a 4 GiB line", 3000);
    u_mem.aw_wait_each = 1'b0;
    u_mem.w_wait_each = 1'b0;

    // No backpressure, each response in the cycle after its last beat
    u_mem.set_latency(0, 0);
    rs_drain_round("no backpressure, responses right after the last beat", 3000);

    // Long responses: the drain must stop at eight bursts outstanding
    u_mem.set_latency(3000, 3500);
    u_mem.outstanding_peak = 0;
    rs_drain_round("responses after 3,000 cycles", 2000);
    note($sformatf("%0d bursts outstanding at most", u_mem.outstanding_peak));

    // The first response held for 20,000 cycles, responses in order behind it
    u_mem.set_latency(1, 30);
    first = u_mem.aw_count;
    u_mem.hold_response(first, u_mem.cycle + 20000);
    rs_drain_round("first response held for 20,000 cycles", 2000);

    // Random stalls on every channel, DRAIN_BASE rewritten in mid-drain
    u_mem.set_latency(1, 60);
    u_mem.set_stalls(60, 60, 40);
    set_gaps(30, 30);
    rs_traffic(3000, 4000, 7, 1'b0);
    settle();
    first = u_mem.aw_count;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    while (u_mem.aw_count < first + 20) @(posedge clk);
    base = -64'(ImageBytes);
    apb_write(RegDrainBaseHi, base[63:32]);
    apb_write(RegDrainBaseLo, base[31:0]);
    wait_drain();
    rs_check_beats("DRAIN_BASE written in mid-drain");

    // Image ending at the top of the address space
    u_mem.set_stalls(0, 30, 0);
    rs_drain_round("image at the top of the address space", 2000);
    expect_reg(RegDrainBaseHi, base[63:32], "DRAIN_BASE_HI");
    expect_reg(RegDrainBaseLo, base[31:0], "DRAIN_BASE_LO");
  endtask

  // Error responses of every kind: last burst, first burst, all bursts
  task automatic test_axi_responses();
    top_cfg_t cfg;
    longint unsigned first;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    calibrate_cmd_delay();
    apb_write(RegDrainBaseHi, 32'h0000_0042);
    apb_write(RegDrainBaseLo, 32'h8000_0000);
    apb_write(RegIntEnable, 32'h1F);
    u_mem.set_latency(1, 40);
    u_mem.set_stalls(10, 10, 10);

    // SLVERR on the last burst, its response after a long wait
    first = u_mem.aw_count;
    u_mem.inject_response(first + ImageBursts - 1, RsRespSlvErr);
    u_mem.hold_response(first + ImageBursts - 1, u_mem.cycle + 60000);
    rs_drain_round("SLVERR on the last burst, answered late", 3000);
    expect_reg(RegStatus, 32'h20, "STATUS.IMAGE_BAD after an error on the last burst", 32'h20);
    if (drain_err_addr_q != drain_base_used + 64'((ImageBursts - 1) * BurstBytes)) begin
      fail("model did not capture the last burst");
    end

    // Mid-drain the flag still tells about the finished drain
    set_gaps(30, 30);
    rs_traffic(3000, 4000, 5, 1'b0);
    settle();
    apb_write(RegIntStatus, 32'h1F);
    first = u_mem.aw_count;
    u_mem.inject_response(first, RsRespDecErr);
    u_mem.inject_response(first + 5, RsRespExOkay);
    u_mem.set_latency(20, 40);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    while (u_mem.b_count < first + 30) @(posedge clk);
    after_monitor();
    expect_reg(RegStatus, 32'h24, "STATUS.IMAGE_BAD of the last finished drain, in mid-drain",
               32'h24);
    expect_reg(RegDrainErrors, model.reg_drain_errors, "DRAIN_ERRORS after DECERR and EXOKAY");
    expect_reg(RegDrainErrAddrLo, drain_err_addr_q[31:0], "DRAIN_ERR_ADDR_LO of a DECERR");
    wait_drain();
    rs_check_beats("DECERR and EXOKAY");
    check_counters();

    // A clean drain clears the flag; mid-drain it still shows the bad one
    rs_drain_round("clean drain", 1000);
    expect_reg(RegStatus, 32'h00, "STATUS.IMAGE_BAD after a clean drain", 32'h20);
    first = u_mem.aw_count;
    u_mem.inject_response(first + 2, RsRespSlvErr);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    while (u_mem.b_count < first + 20) @(posedge clk);
    after_monitor();
    expect_reg(RegStatus, 32'h04, "STATUS.IMAGE_BAD 0 in a failing drain after a clean one",
               32'h24);
    wait_drain();
    check_counters();

    // Every burst fails, DRAIN_ERR left set so the first address stays
    first = u_mem.aw_count;
    for (int unsigned b = 0; b < ImageBursts; b++) begin
      u_mem.inject_response(first + b, (b % 3 == 0) ? RsRespDecErr : RsRespSlvErr);
    end
    apb_write(RegDrainErrors, 0);
    rs_drain_round("every burst fails", 1000);
    expect_reg(RegDrainErrors, ImageBursts, "DRAIN_ERRORS after a drain that failed throughout");

    // Reset under traffic after the failures clears everything
    check_first_cycle = 1'b1;
    rs_async_check = 1'b1;
    rs_traffic(20000, 4000, 9, 1'b0);
    first = u_mem.aw_count;
    u_mem.inject_response(first + 7, RsRespSlvErr);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    while (u_mem.b_count < first + 12) @(posedge clk);
    after_monitor();
    rs_reset_restart(1, cfg);
    rs_drain_round("clean drain after reset", 2000);
  endtask

  // A slave that raises AWREADY only once the burst's data is offered, which
  // AXI4 allows. A master that holds its data back until the address
  // handshake waits for ever; the reset then recovers the block.
  task automatic test_axi_aw_waits_for_w();
    top_cfg_t cfg;
    longint unsigned start_cycle;
    longint unsigned beats_before;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    check_first_cycle = 1'b1;
    rs_async_check = 1'b1;
    u_mem.set_latency(1, 20);
    u_mem.set_stalls(0, 0, 0);
    u_mem.aw_waits_for_w = 1'b1;
    set_gaps(20, 20);
    rs_traffic(2000, 1000, 31, 1'b0);
    settle();
    beats_before = u_mem.w_beats;
    start_cycle = now();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    wait_drain(4 * DrainCycleLimit);
    if (model.swap_busy) begin
      fail($sformatf(
           "drain stuck with a slave that waits for WVALID before AWREADY: %0d addresses, %0d beats in %0d cycles, awvalid %b wvalid %b",
           u_mem.aw_since_reset, u_mem.w_beats - beats_before, now() - start_cycle, awvalid, wvalid));
      u_mem.aw_waits_for_w = 1'b0;
      rs_reset_restart(1, cfg);
    end else begin
      rs_check_beats("slave waiting for data");
      note("drain done with a slave that waits for WVALID before AWREADY");
    end
    u_mem.aw_waits_for_w = 1'b0;
    rs_drain_round("drain with a slave that takes the address first", 2000);
  endtask

  // Drains of empty and sparse epochs: every burst written, zero written back
  // only where a counter was nonzero
  task automatic rs_zero_round(string label, int unsigned keys, int unsigned updates);
    longint unsigned writes;
    longint unsigned nonzero_writes;
    longint unsigned clears;
    longint unsigned reads;
    longint unsigned zero_events;
    int unsigned shadow_nonzero;
    note(label);
    for (int unsigned n = 0; n < updates; n++) begin
      push(rng.below(Lanes), flow_key(rng.below(keys), 77), 16'(1 + rng.below(100)));
    end
    settle();
    cycles(64);
    writes = tcms_enable_probe_pkg::ram_writes;
    nonzero_writes = tcms_enable_probe_pkg::ram_nonzero_writes;
    clears = tcms_enable_probe_pkg::ram_clears;
    reads = tcms_enable_probe_pkg::ram_reads;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    shadow_nonzero = model.core.shadow_nonzero();
    wait_drain();
    cycles(64);
    zero_events = (tcms_enable_probe_pkg::ram_writes - writes) -
        (tcms_enable_probe_pkg::ram_nonzero_writes - nonzero_writes) +
        (tcms_enable_probe_pkg::ram_clears - clears);
    note($sformatf("%s: %0d nonzero counters, %0d zero writes or clears, %0d RAM reads", label,
                   shadow_nonzero, zero_events, tcms_enable_probe_pkg::ram_reads - reads));
    if (zero_events > shadow_nonzero) begin
      fail($sformatf("%s: %0d RAM writes of zero for %0d nonzero counters", label, zero_events,
                     shadow_nonzero));
    end
    if (shadow_nonzero != 0 && zero_events == 0) begin
      fail($sformatf("%s: %0d nonzero counters and no write of zero", label, shadow_nonzero));
    end
    rs_check_beats(label);
  endtask

  task automatic test_axi_zero_regions();
    top_cfg_t cfg;
    cfg = random_cfg(0, 1'b1);
    start(cfg);
    u_mem.set_latency(1, 20);
    u_mem.set_stalls(0, 0, 0);
    set_gaps(0, 0);
    rs_zero_round("empty epoch", 1, 0);
    rs_zero_round("one update", 1, 1);
    rs_zero_round("five keys", 5, 200);
    rs_zero_round("heavy epoch", 20000, 30000);
    rs_zero_round("empty epoch after the heavy one", 1, 0);
    rs_zero_round("empty epoch in the copy of the heavy one", 1, 0);
    rs_zero_round("two keys in the cleared copy", 2, 50);
    check_counters();
  endtask

  // ------------------------------------------------------------------
  // Update corner cases
  // ------------------------------------------------------------------

  // Folded weights of 65,535 up to just below 2^32-1, then through it, then
  // landing on it exactly (65,537 x 65,535 = 2^32-1)
  task automatic test_upd_fold_saturation();
    top_cfg_t cfg;
    logic [127:0] hot;
    logic [127:0] partner[NumRows];
    longint unsigned target;
    cfg = random_cfg(32'h7000_0000, 1'b1);
    start(cfg);
    calibrate_cmd_delay();
    hot = rng.key();
    for (int unsigned r = 0; r < NumRows; r++) partner[r] = partner_key(cfg, hot, r);
    set_gaps(0, 0);

    note("epoch 0: 60,000 large weights on one key, below saturation");
    for (int unsigned n = 0; n < 60000; n++) begin
      if (n % 32 == 1) begin
        push(n % Lanes, partner[(n / 32) % NumRows], 16'hFFFF);
      end else begin
        push(n % Lanes, hot, (n % 7 == 0) ? 16'h8001 : 16'hFFFF);
      end
    end
    note("epoch 1: through saturation, marker taken while the key streams");
    for (int unsigned n = 0; n < 70000; n++) begin
      push(n % Lanes, (n % 29 == 3) ? partner[n % NumRows] : hot, 16'hFFFF - 16'(n % 3));
    end
    apb_write(RegThreshold, 32'hFFFF_FFFE);
    apb_write(RegCmd, 32'(1 << CmdApply));
    target = 58000;
    wait_accepted(target);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    settle();
    check_counters();
    apb_write(RegThreshold, 32'hFFFF_FFFF);
    apb_write(RegCmd, 32'(1 << CmdApply));
    swap_and_drain();

    note("epoch 2: 65,537 updates of 65,535 land on 2^32-1");
    for (int unsigned n = 0; n < 65537; n++) begin
      push(n % Lanes, hot, 16'hFFFF);
      if (n % 1000 == 500) push(n % Lanes, partner[(n / 1000) % NumRows], 16'hFFFF);
    end
    push(0, hot, 16'h0001);
    push(Lanes - 1, hot, 16'hFFFF);
    settle();
    if (model.core.estimate(key_tuple(model.cfg, hot)) != CounterMax) begin
      fail("model did not land on 2^32-1");
    end
    check_counters();
  endtask

  // Identical index tuples on both lanes, and a partial collision on lane 1,
  // with markers taken while they stream at full rate
  task automatic test_upd_marker_fold();
    top_cfg_t cfg;
    logic [127:0] hot;
    logic [127:0] partner[NumRows];
    cfg = random_cfg(400000, 1'b1);
    start(cfg);
    calibrate_cmd_delay();
    hot = rng.key();
    for (int unsigned r = 0; r < NumRows; r++) partner[r] = partner_key(cfg, hot, r);
    set_gaps(0, 0);
    for (int unsigned s = 0; s < 6; s++) begin
      for (int unsigned n = 0; n < 8000; n++) begin
        push(0, hot, 16'(rng.next()));
        if (Lanes > 1) begin
          push(1, (n % 4 == 0) ? partner[(n / 4) % NumRows] : hot, 16'(rng.next()));
        end else if (n % 4 == 0) begin
          push(0, partner[(n / 4) % NumRows], 16'(rng.next()));
        end
      end
      wait_accepted(accepted_total + 1000 + rng.below(5000));
      note($sformatf("marker %0d under full-rate traffic on one key", s));
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      wait_drain();
    end
    settle();

    // Reset while folded updates of the key are in flight
    note("reset under full-rate traffic on one key");
    rs_async_check = 1'b1;
    check_first_cycle = 1'b1;
    for (int unsigned n = 0; n < 8000; n++) begin
      for (int unsigned l = 0; l < Lanes; l++) push(l, hot, 16'(rng.next()));
    end
    wait_accepted(accepted_total + 3000 + rng.below(3000));
    after_monitor();
    rs_reset_restart(0, cfg);
    settle();
    check_counters();
    swap_and_drain();
    rs_check_beats("drain after a reset among folded updates");
  endtask

  // ------------------------------------------------------------------
  // AXI4-Stream rules on both sides
  // ------------------------------------------------------------------

  task automatic test_axis_rules();
    top_cfg_t cfg;
    cfg = random_cfg(20, 1'b1);
    start(cfg);
    u_lane0.scramble_idle = 1'b1;
    u_lane1.scramble_idle = 1'b1;

    note("random data while not valid, every report waits a cycle");
    u_sink.wait_each = 1'b1;
    set_gaps(50, 70);
    rs_traffic(5000, 300, 1, 1'b1);
    settle();
    check_counters();
    swap_and_drain();

    note("valid held for 2,000 cycles without ready");
    set_gaps(0, 0);
    u_sink.hold = 1'b1;
    rs_traffic(4000, 4000, 2, 1'b1);
    rs_wait_stalled("report held and a valid lane not ready", 2, 2000);
    u_sink.hold = 1'b0;
    settle();
    check_counters();

    if (Lanes > 1) begin
      note("lane 1 alone, then lane 0 alone, with gaps");
      set_gaps(100, 20);
      for (int unsigned n = 0; n < 2000; n++) begin
        push(1, flow_key(rng.below(200), 3), 16'(rng.next()));
      end
      wait_lanes_empty();
    end
    set_gaps(20, 100);
    for (int unsigned n = 0; n < 2000; n++) push(0, flow_key(rng.below(200), 3), 16'(rng.next()));
    settle();
    check_counters();
    swap_and_drain();

    note("reset while lanes drive random idle data and the sink waits on every report");
    set_gaps(40, 40);
    rs_traffic(6000, 500, 4, 1'b1);
    cycles(800);
    check_first_cycle = 1'b1;
    rs_reset_restart(1, cfg);
    settle();
    check_counters();
    u_sink.wait_each = 1'b0;
  endtask

  task automatic test_resets(string name);
    case (name)
      "rst_traffic_pulses": test_rst_traffic_pulses();
      "rst_drain_points": test_rst_drain_points();
      "rst_clear_restart": test_rst_clear_restart();
      "axi_backpressure": test_axi_backpressure();
      "axi_responses": test_axi_responses();
      "axi_zero_regions": test_axi_zero_regions();
      "upd_fold_saturation": test_upd_fold_saturation();
      "upd_marker_fold": test_upd_marker_fold();
      "axis_rules": test_axis_rules();
      "axi_aw_waits_for_w": test_axi_aw_waits_for_w();
      "rst_tick_levels": test_rst_tick_levels();
      "reset_hold": test_reset_hold();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask

// Block-level testbench

module tb_tcms_top;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_ref_pkg::*;
  import tcms_ref_top_pkg::*;
  import tcms_top_tb_pkg::*;

  localparam int unsigned Lanes = NumLanes;
  localparam int unsigned BurstBytes = 256;
  localparam int unsigned ImageBursts = ImageBytes / BurstBytes;
  localparam int unsigned BeatsPerImageRow = RowCounters / 4;
  localparam real HalfPeriod = 1.25;
  localparam real Period = 2.5;
  localparam real TickSkew = 0.7;
  localparam real SettleDelay = 0.01;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned ClearLimit = 2000;
  localparam int unsigned FixedLatency = 80;
  localparam int unsigned TimerArmMargin = 8;
  localparam real Euler = 2.718281828459045;

  // Target figures of the specification
  localparam real ThroughputLarge = 1.5;
  localparam real ThroughputSmall = 0.95;
  localparam real WritesPerUpdateLimit = 2.0;
  localparam int unsigned IdleAfterCycles = 32;
  localparam int unsigned DrainCycleLimit = 20000;
  localparam int unsigned SwapStallLimit = 2;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Scan test enable, low except in the scan test
  logic test_en = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  // Whether a test checks pready in the first cycle after reset
  bit                      check_first_cycle = 1'b0;
  bit                      pready_check_due = 1'b0;

  // Update lanes, two drivers in every build
  logic [      1:0]        lane_valid;
  logic [      1:0][127:0] lane_data;
  logic [      1:0][ 15:0] lane_user;
  logic [Lanes-1:0]        s_tvalid;
  logic [Lanes-1:0]        s_tready;
  logic [Lanes-1:0][127:0] s_tdata;
  logic [Lanes-1:0][ 15:0] s_tuser;
  logic                    lane_ready;

  assign s_tvalid = lane_valid[Lanes-1:0];
  assign s_tdata = lane_data[Lanes-1:0];
  assign s_tuser = lane_user[Lanes-1:0];
  assign lane_ready = s_tready[0];

  // Reports
  logic         m_tvalid;
  logic         m_tready;
  logic [191:0] m_tdata;

  // Drain master
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  // Registers and side band
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         epoch_tick = 1'b0;
  logic         irq;

  `include "tb_tcms_top_dut.svh"

  // Bus-functional models
  tcms_axis_lane_bfm #(
      .Seed(101)
  ) u_lane0 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_o(lane_valid[0]),
      .tready_i(lane_ready),
      .tdata_o (lane_data[0]),
      .tuser_o (lane_user[0])
  );

  tcms_axis_lane_bfm #(
      .Seed(202)
  ) u_lane1 (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_o(lane_valid[1]),
      .tready_i(lane_ready),
      .tdata_o (lane_data[1]),
      .tuser_o (lane_user[1])
  );

  tcms_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  tcms_axi_mem_bfm #(
      .MaxOutstanding(8)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready)
  );

  tcms_report_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(m_tvalid),
      .tready_o(m_tready),
      .tdata_i (m_tdata)
  );

  // Count RAM and pipeline register enables
`ifndef TCMS_NETLIST
  bind tcms_ram_1r1w tcms_ram_enable_probe u_enable_probe (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .we_i   (we_i),
      .wmask_i(wmask_i),
      .wdata_i(wdata_i),
      .clr_i  (clr_i)
  );

  // The queue RAM counts toward the idle rule only, so its writes carry no mask
  bind tcms_ram_1r1w_wide tcms_ram_enable_probe u_enable_probe (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .we_i   (we_i),
      .wmask_i(2'b00),
      .wdata_i('0),
      .clr_i  (1'b0)
  );

  bind tcms_pipe_reg tcms_pipe_enable_probe u_enable_probe (
      .clk_i(clk_i),
      .en_i (en_i)
  );

  // Count clock-gate enables on the free-running clock
  bind tcms_clock_gate tcms_gate_enable_probe u_gate_probe (
      .clk_i    (clk_i),
      .en_i     (en_i),
      .test_en_i(test_en_i)
  );
`endif

  // Port rules of the report stream and the drain master
  DrainAwStable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("awvalid dropped before its handshake");

  DrainWStable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("wvalid dropped before its handshake");

  ReportValidStable :
  assert property (@(posedge clk) disable iff (!rst_n) m_tvalid && !m_tready |=> m_tvalid)
  else $error("report valid dropped before its handshake");

  ReadyLanesEqual :
  assert property (@(posedge clk) disable iff (!rst_n) s_tready == {Lanes{s_tready[0]}})
  else $error("s_axis_tready_o bits differ");

  // The first cycle after reset is checked by the reset tests alone
  logic reset_seen_q = 1'b0;

  always @(posedge clk) reset_seen_q <= rst_n;

  PrdataQuietOutsideReads :
  assert property (@(posedge clk) disable iff (!rst_n) !(psel && penable && !pwrite) |-> prdata == '0)
  else fail("prdata_o not 0 outside the access phase of a read");

  PreadyHigh :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q |-> pready)
  else $error("pready low outside reset");

  OutputsKnown :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_tready, m_tvalid, awvalid, wvalid, bready, pready, pslverr, irq}
  ))
  else $error("control output unknown");

  // ------------------------------------------------------------------
  // Test state
  // ------------------------------------------------------------------

  tcms_ref_top_model               model;
  tb_random                        rng;
  string                           test_name;
  longint unsigned                 cycle = 0;
  longint unsigned                 watchdog_limit = 4000000;
  bit                              in_reset = 1'b1;

  // Register mirror
  logic              [        2:0] ctrl_q;
  logic              [IntBits-1:0] int_status_q;
  logic              [IntBits-1:0] int_enable_q;
  logic              [IntBits-1:0] int_events;
  logic              [IntBits-1:0] int_w1c;
  int unsigned                     period_q;
  logic              [       63:0] drain_base_q;
  logic              [       63:0] drain_err_addr_q;
  int unsigned                     last_epoch_q;
  bit                              image_bad_q;
  bit                              clear_done;
  logic              [       11:0] rc_clear_addr;
  bit                              rc_clear;

  // Swap tracking
  bit                              marker_watch;
  longint unsigned                 marker_watch_from;
  bit                              held_pending;
  bit                              expect_disabled_marker;
  longint unsigned                 last_marker_cycle;
  int unsigned                     markers_seen;
  int unsigned                     cmd_marker_delay = 0;
  int unsigned                     tick_marker_delay = 1;
  longint unsigned                 last_cmd_swap_cycle;
  longint unsigned                 last_tick_edge_cycle;

  // Drain tracking
  bit                              drain_active;
  bit                              drain_awvalid_seen;
  int unsigned                     drain_aw;
  int unsigned                     drain_b;
  bit                              drain_bad;
  logic              [       63:0] drain_base_used;
  logic              [       63:0] drain_addresses           [$];
  longint unsigned                 drain_first_awvalid_cycle;
  longint unsigned                 drain_last_b_cycle;
  longint unsigned                 drain_cycles_last;
  int unsigned                     drains_done;
  bit                              drain_checks_on = 1'b1;

  // Traffic statistics
  longint unsigned                 accepted_total;
  longint unsigned                 first_accept_cycle;
  longint unsigned                 last_accept_cycle;
  longint unsigned                 reports_received;
  longint unsigned                 ready_low_cycles;
  longint unsigned                 nonzero_writes_at_reset;

  // ------------------------------------------------------------------
  // Common helpers
  // ------------------------------------------------------------------

  function automatic longint unsigned now();
    return longint'($rtoi(($realtime - HalfPeriod) / Period + 0.5));
  endfunction

  function automatic void fail(string text);
    tb_log::fail(now(), text);
  endfunction

  function automatic void note(string text);
    tb_log::note(now(), text);
  endfunction

  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Step past the monitor of the current edge before reading its state
  task automatic after_monitor();
    #(SettleDelay);
  endtask

  function automatic bit ctrl_enable();
    return ctrl_q[CtrlEnable];
  endfunction

  function automatic report_word_t report_bits(logic [191:0] data);
    report_word_t word;
    word = data;
    return word;
  endfunction

  // ------------------------------------------------------------------
  // Cycle monitor: feeds the model from the ports
  // ------------------------------------------------------------------

  function automatic void monitor_reset();
    if (!in_reset) begin
      note("reset asserted");
    end
    in_reset = 1'b1;
    if (s_tready !== '0 || m_tvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
        bready !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0) begin
      fail("an output that must be low in reset is not");
    end
    model.reset();
    ctrl_q = '0;
    int_status_q = '0;
    int_enable_q = '0;
    period_q = PeriodMin;
    drain_base_q = '0;
    drain_err_addr_q = '0;
    last_epoch_q = 0;
    image_bad_q = 1'b0;
    clear_done = 1'b0;
    marker_watch = 1'b0;
    held_pending = 1'b0;
    expect_disabled_marker = 1'b0;
    drain_active = 1'b0;
    drain_awvalid_seen = 1'b0;
    drain_addresses.delete();
    rc_clear = 1'b0;
  endfunction

  // A swap request from any source, delayed to where its marker can start
  function automatic void swap_request(string source, int unsigned delay);
    if (model.swap_busy || !clear_done || held_pending) begin
      model.reg_held_swaps++;
      held_pending = 1'b1;
      int_events[IntSwapHeld] = 1'b1;
      int_status_q[IntSwapHeld] = 1'b1;
      note($sformatf("swap request from %s held", source));
    end else if (!marker_watch) begin
      marker_watch = 1'b1;
      marker_watch_from = cycle + delay;
    end
  endfunction

  function automatic void take_marker();
    marker_watch = 1'b0;
    markers_seen++;
    last_marker_cycle = cycle;
    int_events[IntSwap] = 1'b1;
    int_status_q[IntSwap] = 1'b1;
    expect_disabled_marker = 1'b0;
    u_mem.clear_memory();
    model.marker();
    note($sformatf("marker taken, epoch %0d begins", model.epoch));
  endfunction

  function automatic void accept(int unsigned lane);
    void'(model.update(lane_data[lane], lane_user[lane]));
    if (accepted_total == 0) begin
      first_accept_cycle = cycle;
    end
    accepted_total++;
    last_accept_cycle = cycle;
  endfunction

  function automatic void apb_commit();
    logic [11:0] word;
    int unsigned index;
    word = {paddr[11:2], 2'b00};
    if (!reg_mapped(word)) begin
      if (!pslverr) fail($sformatf("access to unmapped 0x%03h without pslverr", paddr));
      return;
    end
    if (pslverr) begin
      fail($sformatf("access to mapped 0x%03h with pslverr", paddr));
    end
    if (!pwrite) begin
      return;
    end
    if (reg_read_clear(word)) begin
      rc_clear = 1'b1;
      rc_clear_addr = word;
      return;
    end
    case (word)
      RegCtrl: ctrl_q = pwdata[2:0];
      RegCmd: begin
        if (pwdata[CmdSwap]) begin
          last_cmd_swap_cycle = cycle;
          swap_request("CMD.SWAP", cmd_marker_delay);
        end
        if (pwdata[CmdApply]) begin
          // A report still waiting counts as an update in the block, and the swap is in
          // progress through the cycle of its last write response
          model.apply(
              !ctrl_enable() && model.updates_in_epoch == 0 && !model.swap_busy &&
                      clear_done && !marker_watch && model.expected_reports.size() == 0 &&
                      drain_last_b_cycle != cycle);
        end
      end
      RegIntStatus: int_w1c = pwdata[IntBits-1:0];
      RegIntEnable: int_enable_q = pwdata[IntBits-1:0];
      RegPeriod: period_q = clamp_period(pwdata);
      RegThreshold: model.pending.threshold = pwdata;
      RegMode: model.pending.byte_mode = pwdata[0];
      RegDrainBaseLo: drain_base_q[31:12] = pwdata[31:12];
      RegDrainBaseHi: drain_base_q[63:32] = pwdata;
      default: begin
        if (word >= RegKeyMask0 && word < RegKeyMask0 + 16) begin
          index = (word - RegKeyMask0) / 4;
          model.pending.key_mask[32*index+:32] = pwdata;
        end else if (word >= RegSeed0 && word < RegSeed0 + 16) begin
          index = (word - RegSeed0) / 4;
          model.pending.seed[index] = pwdata;
        end
      end
    endcase
  endfunction

  function automatic void report_handshake();
    report_word_t got;
    report_word_t expected;
    got = report_bits(m_tdata);
    reports_received++;
    if (model.expected_reports.size() == 0) begin
      fail($sformatf(
           "unexpected report key %h estimate %0d epoch %0d", got.key, got.estimate, got.epoch));
      return;
    end
    expected = model.expected_reports.pop_front();
    if (got !== expected) begin
      fail($sformatf(
           "report %0d: key %h estimate %0d epoch %0d, expected key %h estimate %0d epoch %0d",
           reports_received,
           got.key,
           got.estimate,
           got.epoch,
           expected.key,
           expected.estimate,
           expected.epoch
           ));
    end
  endfunction

  // Compare the stored image with the model and check the sketch bounds on it
  function automatic void check_image();
    int unsigned            mismatches;
    longint unsigned        beat;
    logic            [63:0] addr;
    logic            [31:0] got;
    counter_t               expected;
    longint unsigned        keys;
    longint unsigned        over_bound;
    longint unsigned        estimate;
    longint unsigned        truth;
    longint unsigned        plain;
    real                    bound;
    real                    fraction;
    real                    limit;

    mismatches = 0;
    for (int unsigned r = 0; r < NumRows; r++) begin
      for (int unsigned i = 0; i < RowCounters; i++) begin
        addr = drain_base_used + 64'(4 * (r * RowCounters + i));
        if (i % 4 == 0 && !u_mem.beat_written(addr)) begin
          if (mismatches < 5) fail($sformatf("image beat at 0x%h not written", addr));
          mismatches++;
          i += 3;
          continue;
        end
        got = u_mem.read_word(addr);
        expected = model.image(r, i);
        if (got !== expected) begin
          if (mismatches < 10) begin
            fail($sformatf("image row %0d counter %0d is %0d, expected %0d", r, i, got, expected));
          end
          mismatches++;
        end
      end
    end
    if (mismatches != 0) begin
      fail($sformatf("image of epoch %0d: %0d mismatches", model.shadow_epoch, mismatches));
    end

    // Bounds per key, read from the drained image
    keys = 0;
    over_bound = 0;
    bound = Euler * real'(model.shadow_weight) / real'(RowCounters);
    foreach (model.shadow_keys[key]) begin
      estimate = '1;
      for (int unsigned r = 0; r < NumRows; r++) begin
        addr = drain_base_used + 64'(4 * (r * RowCounters + int'(model.shadow_keys[key].tuple[r])));
        estimate = min_u64(estimate, longint'(u_mem.read_word(addr)));
      end
      truth = model.shadow_keys[key].count;
      plain = model.shadow_plain_estimate(key);
      if (estimate < min_u64(truth, longint'(CounterMax))) begin
        fail($sformatf("image estimate %0d of key %h below true count %0d", estimate, key, truth));
      end
      if (estimate > plain) begin
        fail($sformatf(
             "image estimate %0d of key %h above plain count-min %0d", estimate, key, plain));
      end
      if (estimate > truth && real'(estimate - truth) > bound) begin
        over_bound++;
      end
      keys++;
    end
    limit = Euler ** (-real'(NumRows));
    fraction = (keys == 0) ? 0.0 : real'(over_bound) / real'(keys);
    note($sformatf(
         "image of epoch %0d: %0d keys, weight %0d, %0d above e*N/w, fraction %f, limit %f",
         model.shadow_epoch,
         keys,
         model.shadow_weight,
         over_bound,
         fraction,
         limit
         ));
    if (fraction >= limit) begin
      fail($sformatf(
           "count-min bound missed: fraction %f of keys above e*N/w, limit %f", fraction, limit));
    end
  endfunction

  function automatic void drain_finish();
    drain_last_b_cycle = cycle;
    drain_cycles_last  = cycle - drain_first_awvalid_cycle + 1;
    drains_done++;
    note($sformatf(
         "drain of epoch %0d done in %0d cycles%s",
         model.shadow_epoch,
         drain_cycles_last,
         drain_bad ? ", with error responses" : ""
         ));
    if (drain_checks_on) begin
      check_image();
    end
    image_bad_q = drain_bad;
    last_epoch_q = model.shadow_epoch;
    int_events[IntDrainDone] = 1'b1;
    model.drain_done();
    drain_active = 1'b0;
    drain_awvalid_seen = 1'b0;
    if (held_pending) begin
      held_pending = 1'b0;
      marker_watch = 1'b1;
      marker_watch_from = cycle + 1;
    end
  endfunction

  function automatic void drain_monitor();
    logic [63:0] expected_addr;
    logic [63:0] addr;
    if (awvalid && !drain_awvalid_seen) begin
      drain_awvalid_seen = 1'b1;
      drain_first_awvalid_cycle = cycle;
    end
    if (awvalid && awready) begin
      if (!drain_active) begin
        if (!model.shadow_valid && expect_disabled_marker) begin
          held_pending = 1'b0;
          take_marker();
        end
        if (!model.shadow_valid) begin
          fail("drain started without a marker");
        end
        drain_active = 1'b1;
        drain_aw = 0;
        drain_b = 0;
        drain_bad = 1'b0;
        drain_base_used = drain_base_q;
      end
      expected_addr = drain_base_used + 64'(drain_aw * BurstBytes);
      if (awaddr !== expected_addr) begin
        fail($sformatf("drain burst %0d at 0x%h, expected 0x%h", drain_aw, awaddr, expected_addr));
      end
      if (drain_aw >= ImageBursts) begin
        fail("drain writes more bursts than the image holds");
      end
      drain_addresses.push_back(awaddr);
      drain_aw++;
    end
    if (bvalid && bready) begin
      if (!drain_active || drain_addresses.size() == 0) begin
        fail("write response outside a drain");
        return;
      end
      addr = drain_addresses.pop_front();
      drain_b++;
      if (bresp != 2'b00) begin
        model.reg_drain_errors++;
        drain_bad = 1'b1;
        if (!int_status_q[IntDrainErr] && !int_events[IntDrainErr]) begin
          drain_err_addr_q = addr;
        end
        int_events[IntDrainErr] = 1'b1;
      end
      if (drain_b == ImageBursts) begin
        drain_finish();
      end
    end
  endfunction

  function automatic void monitor_cycle();
    int unsigned evictions_before;
    if (in_reset) begin
      note("reset released");
      in_reset = 1'b0;
      nonzero_writes_at_reset = tcms_enable_probe_pkg::ram_nonzero_writes;
      pready_check_due = check_first_cycle;
    end else if (pready_check_due) begin
      // A setup phase in the first cycle after reset has its access phase here
      pready_check_due = 1'b0;
      if (pready !== 1'b1) begin
        fail("pready_o low in the second cycle after reset");
      end
    end
    int_events = '0;
    int_w1c = '0;
    evictions_before = model.total_evictions;

    // Marker: the first cycle with ready low while a swap is due
    if (marker_watch && cycle >= marker_watch_from && ctrl_enable() && !lane_ready) begin
      take_marker();
    end

    // Accepted updates, lane 0 first
    if (lane_ready) begin
      if (!ctrl_enable()) begin
        fail("s_axis_tready_o high while CTRL.ENABLE is 0");
      end
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (s_tvalid[l]) begin
          accept(l);
        end
      end
    end else begin
      ready_low_cycles++;
    end
    if (s_tvalid != '0 && !lane_ready) begin
      model.reg_stall_cycles++;
    end

    // The drain end comes first: a request in its cycle starts a swap at once
    drain_monitor();
    if (psel && penable && pready) begin
      apb_commit();
    end
    if (m_tvalid && m_tready) begin
      report_handshake();
    end

    // Interrupt bits: an event wins over a clear in the same cycle
    if (model.total_evictions != evictions_before) begin
      int_events[IntFilterEvict] = 1'b1;
    end
    int_status_q = (int_status_q & ~int_w1c) | int_events;

    // Counter clears win over increments in the same cycle
    if (rc_clear) begin
      rc_clear = 1'b0;
      case (rc_clear_addr)
        RegUpdates: model.reg_updates = 0;
        RegStallCycles: model.reg_stall_cycles = 0;
        RegHeldSwaps: model.reg_held_swaps = 0;
        RegReports: model.reg_reports = 0;
        RegFilterEvictions: model.reg_evictions = 0;
        RegDrainErrors: model.reg_drain_errors = 0;
        default: ;
      endcase
    end

    if (cycle > watchdog_limit) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, cycle));
      $display("TEST FAILED: %s (%0d errors)", test_name, tb_log::errors);
      $finish;
    end
  endfunction

  always @(posedge clk) begin
    cycle = now();
    if (model != null) begin
      if (!rst_n) begin
        if (!in_reset || cycle <= 1) begin
          monitor_reset();
        end else begin
          check_outputs_in_reset();
        end
      end else begin
        monitor_cycle();
      end
    end
  end

  function automatic void check_outputs_in_reset();
    if (s_tready !== '0 || m_tvalid !== 1'b0 || awvalid !== 1'b0 || wvalid !== 1'b0 ||
        bready !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0) begin
      fail("an output that must be low in reset is not");
    end
  endfunction

  // ------------------------------------------------------------------
  // Sequences
  // ------------------------------------------------------------------

  // Register accesses go through one process, which keeps the APB code in
  // one place; Verilator would otherwise copy it into every caller.
  typedef struct packed {
    logic        write;
    logic        unmapped;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_command_t;

  apb_command_t           apb_commands      [$];
  longint unsigned        apb_issued = 0;
  longint unsigned        apb_completed = 0;
  logic            [31:0] apb_result;

  initial begin
    forever begin
      apb_command_t command;
      wait (apb_issued != apb_completed);
      command = apb_commands.pop_front();
      if (command.unmapped) begin
        u_apb.expect_slverr(command.write, command.addr, command.data);
      end else if (command.write) begin
        u_apb.write(command.addr, command.data);
      end else begin
        u_apb.read(command.addr, apb_result);
      end
      apb_completed++;
    end
  end

  task automatic apb_access(apb_command_t command, output logic [31:0] data);
    longint unsigned ticket;
    apb_commands.push_back(command);
    apb_issued++;
    ticket = apb_issued;
    wait (apb_completed == ticket);
    data = apb_result;
    after_monitor();
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_access('{write: 1'b1, unmapped: 1'b0, addr: addr, data: data}, unused);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    apb_access('{write: 1'b0, unmapped: 1'b0, addr: addr, data: '0}, data);
  endtask

  task automatic apb_unmapped(bit write, logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb_access('{write: write, unmapped: 1'b1, addr: addr, data: data}, unused);
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string name,
                            logic [31:0] mask = '1);
    logic [31:0] data;
    apb_read(addr, data);
    tb_log::check_register(now(), name, data, expected, mask);
  endtask

  // Assert reset away from the clock edge, release it right after an edge
  task automatic apply_reset(int unsigned length = ResetCycles);
    #(TickSkew);
    rst_n = 1'b0;
    cycles(length);
    #(SettleDelay);
    rst_n = 1'b1;
  endtask

  // Wait for the memory clear, polling STATUS from the first cycle after reset
  task automatic wait_clear();
    logic [31:0] status;
    longint unsigned start;
    bit saw_clearing;
    start = now();
    saw_clearing = 1'b0;
    do begin
      apb_read(RegStatus, status);
      if (status[StatusClearing]) saw_clearing = 1'b1;
      if (now() - start > ClearLimit) begin
        fail("STATUS.CLEARING did not fall");
        break;
      end
    end while (status[StatusClearing]);
    clear_done = 1'b1;
    if (!saw_clearing) begin
      fail("STATUS.CLEARING was not seen after reset");
    end
    note($sformatf("memory clear done after about %0d cycles", now() - start));
  endtask

  task automatic reset_block();
    apply_reset();
    wait_clear();
  endtask

  task automatic set_ctrl(bit enable, bit timer = 1'b0, bit tick = 1'b0);
    apb_write(RegCtrl, {29'b0, tick, timer, enable});
  endtask

  // Write the pending set and apply it
  task automatic write_cfg(top_cfg_t cfg, bit apply = 1'b1);
    for (int unsigned n = 0; n < 4; n++) begin
      apb_write(RegKeyMask0 + 12'(4 * n), cfg.key_mask[32*n+:32]);
    end
    for (int unsigned n = 0; n < 4; n++) begin
      apb_write(RegSeed0 + 12'(4 * n), cfg.seed[n]);
    end
    apb_write(RegMode, {31'b0, cfg.byte_mode});
    apb_write(RegThreshold, cfg.threshold);
    if (apply) begin
      apb_write(RegCmd, 32'(1 << CmdApply));
    end
  endtask

  function automatic top_cfg_t random_cfg(logic [31:0] threshold, bit byte_mode);
    top_cfg_t cfg;
    cfg = reset_cfg();
    for (int unsigned n = 0; n < MaxRows; n++) begin
      cfg.seed[n] = rng.next();
    end
    cfg.threshold = threshold;
    cfg.byte_mode = byte_mode;
    return cfg;
  endfunction

  function automatic void push(int unsigned lane, logic [127:0] key, logic [15:0] weight);
    if (lane == 0) begin
      u_lane0.push(key, weight);
    end else begin
      u_lane1.push(key, weight);
    end
  endfunction

  function automatic void set_gaps(int unsigned lane0_percent, int unsigned lane1_percent);
    u_lane0.gap_percent = lane0_percent;
    u_lane1.gap_percent = lane1_percent;
  endfunction

  function automatic int unsigned lanes_queued();
    return u_lane0.queued() + ((Lanes > 1) ? u_lane1.queued() : 0);
  endfunction

  // Long waits and checks run in one process, for the same reason as the
  // register accesses: Verilator copies a called task into every caller.
  typedef enum int {
    StepWaitLanesEmpty,
    StepSettle,
    StepWaitMarker,
    StepWaitDrain,
    StepSwapAndDrain,
    StepCheckCounters
  } step_e;

  typedef struct {
    step_e           kind;
    longint unsigned limit;
  } step_t;

  step_t           steps[$];
  longint unsigned steps_issued = 0;
  longint unsigned steps_done = 0;

  task automatic run_step(step_e kind, longint unsigned limit);
    longint unsigned ticket;
    steps.push_back('{kind: kind, limit: limit});
    steps_issued++;
    ticket = steps_issued;
    wait (steps_done == ticket);
    after_monitor();
  endtask

  task automatic wait_lanes_empty(longint unsigned limit = 4000000);
    run_step(StepWaitLanesEmpty, limit);
  endtask

  task automatic settle(int unsigned limit = 200000);
    run_step(StepSettle, limit);
  endtask

  task automatic wait_marker(int unsigned limit = 2000);
    run_step(StepWaitMarker, limit);
  endtask

  task automatic wait_drain(longint unsigned limit = 600000);
    run_step(StepWaitDrain, limit);
  endtask

  task automatic swap_and_drain();
    run_step(StepSwapAndDrain, 0);
  endtask

  task automatic check_counters();
    run_step(StepCheckCounters, 0);
  endtask

  task automatic wait_lanes_empty_body(longint unsigned limit = 4000000);
    longint unsigned start;
    after_monitor();
    start = now();
    while (lanes_queued() != 0) begin
      @(posedge clk);
      if (now() - start > limit) begin
        fail("lanes did not drain");
        break;
      end
    end
  endtask

  // Wait until every update is in and every expected report has left
  task automatic settle_body(int unsigned limit = 200000);
    longint unsigned start;
    after_monitor();
    wait_lanes_empty_body();
    cycles(64);
    start = now();
    while (model.expected_reports.size() != 0) begin
      @(posedge clk);
      if (now() - start > limit) begin
        fail($sformatf("%0d expected reports never came", model.expected_reports.size()));
        break;
      end
    end
    cycles(16);
  endtask

  // Wait until the accepted count reaches a target, which the queued lanes must hold
  task automatic wait_accepted(longint unsigned target);
    while (accepted_total < target) begin
      if (lanes_queued() == 0) begin
        fail($sformatf("stream ran out at %0d accepted updates, before %0d", accepted_total, target
             ));
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_marker_body(int unsigned limit = 2000);
    longint unsigned start;
    after_monitor();
    start = now();
    while (marker_watch || held_pending) begin
      @(posedge clk);
      if (now() - start > limit + (drain_active ? 400000 : 0)) begin
        fail("swap marker not seen");
        marker_watch = 1'b0;
        break;
      end
    end
  endtask

  task automatic wait_drain_body(longint unsigned limit = 600000);
    longint unsigned start;
    after_monitor();
    start = now();
    while (model.swap_busy || marker_watch || held_pending) begin
      @(posedge clk);
      if (now() - start > limit) begin
        fail("drain did not finish");
        break;
      end
    end
    cycles(4);
  endtask

  task automatic swap_and_drain_body();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker_body();
    wait_drain_body();
  endtask

  // A marker taken while CTRL.ENABLE is 0 cannot be seen on ready, so it is
  // found through EPOCH; no update can be accepted meanwhile.
  task automatic marker_while_disabled(int unsigned limit = 4000);
    logic [31:0] epoch_now;
    longint unsigned start;
    int unsigned epoch_before;
    start = now();
    epoch_before = model.epoch;
    expect_disabled_marker = 1'b1;
    do begin
      apb_read(RegEpoch, epoch_now);
      if (now() - start > limit) begin
        fail("EPOCH did not advance while disabled");
        expect_disabled_marker = 1'b0;
        return;
      end
    end while (epoch_now == epoch_before);
    if (expect_disabled_marker) begin
      marker_watch = 1'b0;
      held_pending = 1'b0;
      take_marker();
    end
  endtask

  task automatic tick_pulse(int unsigned high_cycles = 3, int unsigned low_cycles = 3);
    #(TickSkew);
    epoch_tick = 1'b1;
    last_tick_edge_cycle = now() + 1;
    @(posedge clk);
    if (ctrl_q[CtrlTickEn]) begin
      swap_request("epoch_tick_i", tick_marker_delay);
    end
    cycles(high_cycles - 1);
    #(TickSkew);
    epoch_tick = 1'b0;
    @(posedge clk);
    cycles(low_cycles - 1);
  endtask

  // Measure the cycles from a CMD.SWAP write to its marker, with no traffic
  task automatic calibrate_cmd_delay();
    int unsigned saved;
    saved = cmd_marker_delay;
    cmd_marker_delay = 0;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    cmd_marker_delay = int'(last_marker_cycle - last_cmd_swap_cycle);
    note($sformatf("CMD.SWAP to marker: %0d cycles", cmd_marker_delay));
    wait_drain();
  endtask

  task automatic calibrate_tick_delay();
    tick_marker_delay = 1;
    tick_pulse();
    wait_marker();
    tick_marker_delay = int'(last_marker_cycle - last_tick_edge_cycle);
    if (tick_marker_delay < 2) begin
      fail($sformatf(
           "marker %0d cycles after the tick edge, the two-flop synchronizer needs more",
           tick_marker_delay
           ));
    end
    note($sformatf("epoch_tick_i edge to marker: %0d cycles", tick_marker_delay));
    wait_drain();
  endtask

  // Read every predictable counter; the block must be quiet
  task automatic check_counters_body();
    logic [11:0] addr[12];
    logic [31:0] expected[12];
    logic [31:0] mask[12];
    string name[12];
    logic [31:0] folds;
    addr = '{
        RegUpdates,
        RegReports,
        RegFilterEvictions,
        RegDrainErrors,
        RegHeldSwaps,
        RegStallCycles,
        RegEpoch,
        RegLastEpoch,
        RegDrainErrAddrLo,
        RegDrainErrAddrHi,
        RegIntStatus,
        RegStatus
    };
    expected = '{
        model.reg_updates,
        model.reg_reports,
        model.reg_evictions,
        model.reg_drain_errors,
        model.reg_held_swaps,
        model.reg_stall_cycles,
        model.epoch,
        last_epoch_q,
        drain_err_addr_q[31:0],
        drain_err_addr_q[63:32],
        32'(int_status_q),
        {26'b0, image_bad_q, model.apply_armed, 4'b0}
    };
    name = '{
        "UPDATES",
        "REPORTS",
        "FILTER_EVICTIONS",
        "DRAIN_ERRORS",
        "HELD_SWAPS",
        "STALL_CYCLES",
        "EPOCH",
        "LAST_EPOCH",
        "DRAIN_ERR_ADDR_LO",
        "DRAIN_ERR_ADDR_HI",
        "INT_STATUS",
        "STATUS.IMAGE_BAD and APPLY_PENDING"
    };
    foreach (mask[i]) mask[i] = (addr[i] == RegStatus) ? 32'h30 : 32'hFFFF_FFFF;
    foreach (addr[i]) begin
      expect_reg(addr[i], expected[i], name[i], mask[i]);
    end
    apb_read(RegFolds, folds);
    note($sformatf(
         "registers: UPDATES %0d REPORTS %0d FILTER_EVICTIONS %0d HELD_SWAPS %0d FOLDS %0d",
         model.reg_updates,
         model.reg_reports,
         model.reg_evictions,
         model.reg_held_swaps,
         folds
         ));
    if (irq !== |(int_status_q & int_enable_q)) begin
      fail($sformatf("irq_o is %b, expected %b", irq, |(int_status_q & int_enable_q)));
    end
  endtask

  initial begin
    forever begin
      step_t step;
      wait (steps_issued != steps_done);
      step = steps.pop_front();
      case (step.kind)
        StepWaitLanesEmpty: wait_lanes_empty_body(step.limit);
        StepSettle: settle_body(int'(step.limit));
        StepWaitMarker: wait_marker_body(int'(step.limit));
        StepWaitDrain: wait_drain_body(step.limit);
        StepSwapAndDrain: swap_and_drain_body();
        default: check_counters_body();
      endcase
      steps_done++;
    end
  end

  // Common start: reset, configuration applied at once, block enabled
  task automatic start(top_cfg_t cfg, bit enable = 1'b1);
    reset_block();
    write_cfg(cfg);
    if (model.apply_armed) begin
      fail("CMD.APPLY while disabled and empty did not take effect at once");
    end
    expect_reg(RegStatus, 32'h0, "STATUS.APPLY_PENDING after CMD.APPLY at once", 32'h10);
    if (enable) begin
      set_ctrl(1'b1);
    end
  endtask

  function automatic logic [127:0] random_key_from(int unsigned flows, int unsigned salt);
    return flow_key(rng.below(flows), salt);
  endfunction

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  task automatic test_smoke();
    top_cfg_t cfg;
    logic [127:0] keys[20];
    logic [31:0] status_before;
    logic [31:0] status_after;
    cfg = random_cfg(5, 1'b0);
    start(cfg);
    foreach (keys[k]) keys[k] = rng.key();
    set_gaps(20, 20);
    for (int unsigned n = 0; n < 200; n++) begin
      push(0, keys[rng.below(20)], 16'(rng.next()));
    end
    settle();
    check_counters();
    expect_reg(RegStatus, 32'h40, "STATUS.IDLE before the swap", 32'h4F);
    apb_read(RegStatus, status_before);
    swap_and_drain();
    apb_read(RegStatus, status_after);
    if (status_after[StatusActiveCopy] == status_before[StatusActiveCopy]) begin
      fail("STATUS.ACTIVE_COPY did not change at the swap");
    end
    for (int unsigned n = 0; n < 50; n++) begin
      push(0, keys[rng.below(5)], 16'(rng.next()));
    end
    settle();
  endtask

  task automatic test_same_keys();
    top_cfg_t cfg;
    logic [127:0] keys[8];
    logic [127:0] key;
    cfg = random_cfg(40, 1'b1);
    start(cfg);
    foreach (keys[k]) keys[k] = rng.key();

    // Lockstep lanes so both carry the same key in one cycle
    u_lane0.set_seed(77);
    u_lane1.set_seed(77);
    set_gaps(0, 0);
    for (int unsigned n = 0; n < 3000; n++) begin
      key = keys[rng.below(8)];
      push(0, key, 16'(rng.below(20)));
      push(1, key, 16'(rng.below(20)));
    end
    settle();
    check_counters();
    swap_and_drain();
    set_gaps(30, 30);
    for (int unsigned n = 0; n < 3000; n++) begin
      key = keys[rng.below(3)];
      push(0, key, 16'(1 + rng.below(3)));
      push(1, key, 16'(1 + rng.below(3)));
    end
    settle();
  endtask

  task automatic test_gaps_backpressure();
    top_cfg_t cfg;
    tb_zipf   zipf;
    cfg = random_cfg(12, 1'b0);
    cfg.key_mask[63:32] = 32'h0;
    cfg.key_mask[127:120] = 8'h0F;
    start(cfg);
    zipf = new(2000, 1.1);
    u_mem.set_latency(5, 120);
    u_mem.set_stalls(30, 30, 20);
    set_gaps(10, 60);
    u_sink.stall_percent = 50;
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned n = 0; n < 4000; n++) begin
        // Random bits in the masked-off word, so raw keys merge after the mask
        push(n % Lanes, flow_key(zipf.sample(rng.uniform()), 0) ^ {64'b0, rng.next(), 32'b0},
             16'(rng.next()));
      end
      if (round == 1) begin
        // Hold reports until the queue fills and the intake stalls
        u_sink.hold = 1'b1;
        cycles(3000);
        u_sink.hold = 1'b0;
      end
      settle();
      check_counters();
      swap_and_drain();
    end
  endtask

  // Find a key whose index equals that of the base key in one row only
  function automatic logic [127:0] partner_key(top_cfg_t cfg, logic [127:0] base, int unsigned row);
    tuple_t base_tuple;
    tuple_t tuple;
    logic [127:0] candidate;
    bit others_differ;
    base_tuple = key_tuple(cfg, base & cfg.key_mask);
    for (int unsigned attempt = 0; attempt < 4000000; attempt++) begin
      candidate = rng.key();
      tuple = key_tuple(cfg, candidate & cfg.key_mask);
      if (tuple[row] == base_tuple[row]) begin
        others_differ = 1'b1;
        for (int unsigned r = 0; r < NumRows; r++) begin
          if (r != row && tuple[r] == base_tuple[r]) others_differ = 1'b0;
        end
        if (others_differ) return candidate;
      end
    end
    fail("no partner key found");
    return base;
  endfunction

  task automatic test_partial_collision();
    top_cfg_t cfg;
    logic [127:0] base[NumRows];
    logic [127:0] partner[NumRows];
    cfg = random_cfg(30, 1'b1);
    start(cfg);
    for (int unsigned r = 0; r < NumRows; r++) begin
      base[r] = rng.key();
      partner[r] = partner_key(cfg, base[r], r);
      note($sformatf(
           "row %0d: keys %h and %h share index %0d",
           r,
           base[r],
           partner[r],
           key_tuple(
               cfg, base[r]
           ) [r]
           ));
    end

    // Every distance from 0 to 7 updates, on one lane and across lanes
    set_gaps(0, 0);
    for (int unsigned r = 0; r < NumRows; r++) begin
      for (int unsigned distance = 0; distance < 8; distance++) begin
        for (int unsigned repeat_count = 0; repeat_count < 20; repeat_count++) begin
          push(0, base[r], 16'(1 + rng.below(9)));
          for (int unsigned filler = 0; filler < distance; filler++) begin
            push(0, rng.key(), 16'(rng.below(4)));
          end
          push(0, partner[r], 16'(1 + rng.below(9)));
          if (Lanes > 1) begin
            for (int unsigned filler = 0; filler <= distance; filler++) begin
              push(1, (filler == distance) ? partner[r] : rng.key(), 16'(1 + rng.below(9)));
            end
            push(1, base[r], 16'(1 + rng.below(9)));
          end
        end
      end
    end
    settle();
    check_counters();
    swap_and_drain();
    set_gaps(15, 35);
    for (int unsigned n = 0; n < 6000; n++) begin
      int unsigned r;
      r = rng.below(NumRows);
      push(rng.below(Lanes), rng.chance(50) ? base[r] : partner[r], 16'(rng.below(100)));
    end
    settle();
  endtask

  // Swaps taken while updates stream in at the rate the block sustains
  task automatic test_swap_in_flight();
    top_cfg_t cfg;
    tb_zipf zipf;
    longint unsigned target;
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    calibrate_cmd_delay();
    zipf = new(5000, 1.1);

    // One lane at full rate, every new key reported with its epoch
    set_gaps(0, 100);
    for (int unsigned n = 0; n < 80000; n++) begin
      push(0, flow_key(zipf.sample(rng.uniform()), 1), 16'h1);
    end
    for (int unsigned s = 0; s < 3; s++) begin
      target = accepted_total + 1000 + rng.below(2000);
      wait_accepted(target);
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      wait_drain();
    end
    settle();
    check_counters();

    // Both lanes with gaps, threshold high enough to keep the reporter ahead
    cfg.threshold = 4;
    write_cfg(cfg);
    set_gaps(30, 30);
    for (int unsigned n = 0; n < 100000; n++) begin
      push(n % Lanes, flow_key(zipf.sample(rng.uniform()), 2), 16'h1);
    end
    for (int unsigned s = 0; s < 3; s++) begin
      target = accepted_total + 1000 + rng.below(3000);
      wait_accepted(target);
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      wait_drain();
    end
    settle();
  endtask

  task automatic test_saturation();
    top_cfg_t cfg;
    logic [127:0] key;
    logic [127:0] other;
    cfg = random_cfg(32'hFFFF_FFFF, 1'b1);
    start(cfg);
    key   = rng.key();
    other = rng.key();
    set_gaps(0, 0);

    // One key at full rate on every lane, weight 65,535, after an offset of
    // 1,000 so the sum steps over 2^32-1 instead of landing on it
    push(0, key, 16'd1000);
    for (int unsigned n = 0; n < 70000; n++) begin
      push(n % Lanes, key, 16'hFFFF);
    end
    for (int unsigned n = 0; n < 200; n++) begin
      push(n % Lanes, (n % 3 == 0) ? other : key, 16'hFFFF);
    end
    settle();
    check_counters();
    if (model.core.estimate(key_tuple(model.cfg, key)) != CounterMax) begin
      fail("model did not saturate");
    end
  endtask

  task automatic test_slverr_reset();
    top_cfg_t cfg;
    tb_zipf   zipf;
    check_first_cycle = 1'b1;
    cfg = random_cfg(50, 1'b0);
    start(cfg);
    zipf = new(3000, 1.1);
    apb_write(RegDrainBaseLo, 32'h1234_5FFF);
    apb_write(RegDrainBaseHi, 32'h0000_00A5);
    apb_write(RegIntEnable, 32'h1F);
    u_mem.set_latency(10, 60);
    u_mem.set_stalls(20, 20, 10);

    // First drain: three failing bursts, the first one captured
    set_gaps(20, 40);
    for (int unsigned n = 0; n < 5000; n++) begin
      push(n % Lanes, flow_key(zipf.sample(rng.uniform()), 3), 16'h1);
    end
    settle();
    u_mem.inject_slverr(u_mem.aw_count + ImageBursts / 3);
    u_mem.inject_slverr(u_mem.aw_count + ImageBursts / 3 + 1);
    u_mem.inject_slverr(u_mem.aw_count + 2 * ImageBursts / 3);
    swap_and_drain();
    check_counters();
    expect_reg(RegStatus, 32'h20, "STATUS.IMAGE_BAD", 32'h20);

    // Second drain after clearing DRAIN_ERR captures again
    apb_write(RegIntStatus, 32'(1 << IntDrainErr));
    for (int unsigned n = 0; n < 3000; n++) begin
      push(n % Lanes, flow_key(zipf.sample(rng.uniform()), 3), 16'h1);
    end
    settle();
    u_mem.inject_slverr(u_mem.aw_count + 5);
    u_mem.inject_slverr(u_mem.aw_count + ImageBursts - 1);
    swap_and_drain();
    check_counters();

    // Clean drain clears IMAGE_BAD
    swap_and_drain();
    expect_reg(RegStatus, 32'h0, "STATUS.IMAGE_BAD after a clean drain", 32'h20);

    // Reset in the middle of a drain with traffic running
    for (int unsigned n = 0; n < 20000; n++) begin
      push(n % Lanes, flow_key(zipf.sample(rng.uniform()), 4), 16'h1);
    end
    cycles(2000);
    u_mem.inject_slverr(u_mem.aw_count + 40);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    while (u_mem.b_count < longint'(drains_done) * ImageBursts + 100) @(posedge clk);
    note("reset during drain and traffic");
    apply_reset();
    if (u_lane0.queued() == 0) begin
      fail("traffic had stopped before the reset");
    end
    wait_clear();
    cfg = random_cfg(20, 1'b0);
    write_cfg(cfg);
    set_ctrl(1'b1);
    settle();
    check_counters();
    swap_and_drain();
  endtask

  // Reset alone in mid-traffic, then every port in the first cycle after
  task automatic test_reset_traffic();
    top_cfg_t cfg;
    logic [31:0] data;
    check_first_cycle = 1'b1;
    cfg = random_cfg(25, 1'b0);
    start(cfg);
    set_gaps(10, 20);
    u_sink.stall_percent = 30;
    u_mem.set_latency(1, 30);
    u_mem.set_stalls(10, 10, 10);
    for (int unsigned n = 0; n < 12000; n++) begin
      push(n % Lanes, random_key_from(400, 5), 16'h1);
    end
    cycles(1500);
    u_lane0.offer_in_reset = 1'b1;
    u_lane1.offer_in_reset = 1'b1;
    note("reset in mid-traffic");
    apply_reset();

    // First cycle after reset: register access, offered updates and reports ready
    u_sink.hold = 1'b0;
    u_sink.stall_percent = 0;
    fork
      begin
        apb_read(RegStatus, data);
        if (!data[StatusClearing]) fail("STATUS.CLEARING not set right after reset");
      end
      begin
        #(TickSkew);
        epoch_tick = 1'b1;
        cycles(3);
        #(TickSkew);
        epoch_tick = 1'b0;
      end
    join
    u_lane0.offer_in_reset = 1'b0;
    u_lane1.offer_in_reset = 1'b0;

    // Requests during the clear are held and merged
    set_ctrl(1'b0, 1'b0, 1'b1);
    tick_pulse(2, 2);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    apb_read(RegStatus, data);
    if (data[StatusClearing]) begin
      if (!data[StatusHeld]) fail("STATUS.HELD not set for a request during the clear");
    end else begin
      fail("clear ended before the held requests were made; the test needs a longer clear");
    end
    wait_clear();
    marker_while_disabled();
    wait_drain();
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after the clear");

    // Traffic after reset
    write_cfg(cfg);
    set_ctrl(1'b1);
    settle();
    check_counters();
    swap_and_drain();
    for (int unsigned n = 0; n < 3000; n++) begin
      push(n % Lanes, random_key_from(300, 6), 16'h1);
    end
    settle();
  endtask

  // Configuration writes while a marker is in flight and while disabled
  task automatic test_cfg_marker();
    top_cfg_t cfg;
    top_cfg_t next_cfg;
    logic [31:0] status;
    cfg = random_cfg(3, 1'b0);
    start(cfg);

    // Reports held so the marker waits behind them
    set_gaps(0, 0);
    u_sink.hold = 1'b1;
    for (int unsigned n = 0; n < 8; n++) begin
      push(0, rng.key(), 16'h1);
      push(0, rng.key(), 16'h1);
    end
    for (int unsigned n = 0; n < 12; n++) begin
      push(0, flow_key(n, 9), 16'h1);
      push(0, flow_key(n, 9), 16'h1);
      push(0, flow_key(n, 9), 16'h1);
    end
    wait_lanes_empty();
    cycles(50);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    next_cfg = random_cfg(2, 1'b1);
    next_cfg.key_mask[31:0] = 32'h00FF_FFFF;
    write_cfg(next_cfg);
    apb_read(RegStatus, status);
    if (!status[StatusApplyPending]) fail("STATUS.APPLY_PENDING not set while a swap is in flight");
    if (!status[StatusSwapBusy]) fail("STATUS.SWAP_BUSY not set while the marker waits");
    cycles(300);
    u_sink.hold = 1'b0;
    wait_drain();
    for (int unsigned n = 0; n < 600; n++) begin
      push(n % Lanes, flow_key(rng.below(50), 10), 16'(rng.below(5)));
    end
    settle();
    swap_and_drain();
    expect_reg(RegStatus, 32'h0, "STATUS.APPLY_PENDING after the marker", 32'h10);
    for (int unsigned n = 0; n < 600; n++) begin
      push(n % Lanes, flow_key(rng.below(50), 10), 16'(rng.below(5)));
    end
    settle();
    swap_and_drain();

    // A pending write in the marker cycle belongs to the next marker
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_tick_delay();
    if (tick_marker_delay >= 2) begin
      apb_write(RegCmd, 32'(1 << CmdApply));
      fork
        tick_pulse();
        begin
          cycles(tick_marker_delay - 1);
          apb_write(RegThreshold, 32'd1);
        end
      join
      wait_marker();
      if (last_marker_cycle != last_tick_edge_cycle + tick_marker_delay) begin
        fail("marker did not come at the calibrated cycle");
      end
      wait_drain();
      for (int unsigned n = 0; n < 300; n++) begin
        push(n % Lanes, flow_key(rng.below(60), 11), 16'h1);
      end
      settle();

      // CMD.APPLY in the marker cycle also waits for the next marker
      fork
        tick_pulse();
        begin
          cycles(tick_marker_delay - 1);
          apb_write(RegCmd, 32'(1 << CmdApply));
        end
      join
      wait_marker();
      wait_drain();
      for (int unsigned n = 0; n < 300; n++) begin
        push(n % Lanes, flow_key(rng.below(60), 11), 16'h1);
      end
      settle();
      swap_and_drain();
      for (int unsigned n = 0; n < 300; n++) begin
        push(n % Lanes, flow_key(rng.below(60), 11), 16'h1);
      end
      settle();
    end else begin
      fail(
          $sformatf(
          "tick to marker is %0d cycles, too short to land a write on the marker", tick_marker_delay
          ));
    end
    swap_and_drain();

    // Disabled with counts in the active copy: APPLY waits for the marker
    set_ctrl(1'b1);
    for (int unsigned n = 0; n < 400; n++) begin
      push(n % Lanes, flow_key(rng.below(40), 12), 16'h1);
    end
    settle();
    set_ctrl(1'b0);
    next_cfg = random_cfg(5, 1'b0);
    write_cfg(next_cfg);
    if (!model.apply_armed) fail("model applied at once with counts in the copy");
    expect_reg(RegStatus, 32'h10, "STATUS.APPLY_PENDING with counts in the copy", 32'h10);
    set_ctrl(1'b1);
    for (int unsigned n = 0; n < 400; n++) begin
      push(n % Lanes, flow_key(rng.below(40), 12), 16'h1);
    end
    settle();
    swap_and_drain();

    // Disabled and empty: APPLY takes effect at once
    set_ctrl(1'b0);
    next_cfg = random_cfg(4, 1'b1);
    write_cfg(next_cfg);
    expect_reg(RegStatus, 32'h0, "STATUS.APPLY_PENDING after an immediate APPLY", 32'h10);
    set_ctrl(1'b1);
    for (int unsigned n = 0; n < 400; n++) begin
      push(n % Lanes, flow_key(rng.below(40), 13), 16'(rng.below(9)));
    end
    settle();
  endtask

  // Requests from all three sources in one cycle, then during a drain
  task automatic test_swap_sources();
    top_cfg_t cfg;
    longint unsigned period_seen;
    longint unsigned previous;
    longint unsigned predicted;
    int unsigned markers_before;
    int unsigned held_before;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_cmd_delay();
    calibrate_tick_delay();

    // Timer period as seen between two timer markers
    apb_write(RegPeriod, PeriodMin);
    marker_watch = 1'b1;
    marker_watch_from = now();
    set_ctrl(1'b1, 1'b1, 1'b1);
    wait_marker(3 * PeriodMin);
    wait_drain();
    previous = last_marker_cycle;
    marker_watch = 1'b1;
    marker_watch_from = previous + PeriodMin - TimerArmMargin;
    wait_marker(3 * PeriodMin);
    period_seen = last_marker_cycle - previous;
    note($sformatf("timer markers %0d cycles apart, PERIOD %0d", period_seen, PeriodMin));
    wait_drain();

    // CMD.SWAP and the tick aimed at the next timer marker
    predicted = last_marker_cycle + period_seen;
    markers_before = markers_seen;
    held_before = model.reg_held_swaps;
    marker_watch = 1'b1;
    marker_watch_from = predicted - TimerArmMargin;
    fork
      begin
        while (now() + 2 + cmd_marker_delay < predicted) @(posedge clk);
        apb_write(RegCmd, 32'(1 << CmdSwap));
      end
      begin
        while (now() + 1 + tick_marker_delay < predicted) @(posedge clk);
        tick_pulse();
      end
    join
    wait_marker(200);
    if (last_marker_cycle != predicted) begin
      fail($sformatf(
           "marker at cycle %0d, the three sources were aimed at %0d", last_marker_cycle, predicted
           ));
    end
    wait_drain();
    cycles(200);
    if (markers_seen != markers_before + 1) fail("requests in one cycle made more than one swap");
    if (model.reg_held_swaps != held_before) fail("model held a request made in the marker cycle");
    expect_reg(RegEpoch, model.epoch, "EPOCH after three requests in one cycle");
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after three requests in one cycle");

    // Slow memory so the timer also falls due inside the drain
    u_mem.set_latency(440, 480);
    previous = last_marker_cycle;
    marker_watch = 1'b1;
    marker_watch_from = previous + period_seen - TimerArmMargin;
    wait_marker(3 * PeriodMin);
    cycles(1000);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    cycles(500);
    tick_pulse();
    expect_reg(RegStatus, 32'h0000_000E, "STATUS.SWAP_BUSY, DRAINING and HELD", 32'h0000_000E);
    markers_before = markers_seen;
    while (now() < last_marker_cycle + period_seen + 100) @(posedge clk);
    if (!model.swap_busy) begin
      fail("drain ended before the timer fell due; the memory is not slow enough");
    end else begin
      model.reg_held_swaps++;
    end

    // One merged swap follows the drain; stop the timer before it falls due again
    while (markers_seen == markers_before) begin
      @(posedge clk);
      if (now() > last_marker_cycle + 400000) begin
        fail("held swap never started");
        break;
      end
    end
    set_ctrl(1'b1, 1'b0, 1'b1);
    u_mem.set_latency(1, 20);
    wait_drain(1000000);
    cycles(200);
    if (markers_seen != markers_before + 1) begin
      fail($sformatf(
           "%0d swaps after the drain, expected one merged swap", markers_seen - markers_before));
    end
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after held requests");
    expect_reg(RegIntStatus, 32'(1 << IntSwapHeld), "INT_STATUS.SWAP_HELD", 32'(1 << IntSwapHeld));

    // A request in the cycle of the last write response starts a swap at once
    apb_write(RegIntStatus, 32'h1F);
    drain_end_meets_request();
  endtask

  task automatic drain_end_meets_request();
    longint unsigned first_burst;
    longint unsigned release_cycle;
    int unsigned held_before;
    int unsigned markers_before;
    first_burst = u_mem.aw_count;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    // The model raises bvalid at the edge its count reaches the hold, and the
    // handshake follows one cycle later
    after_monitor();
    release_cycle = now() + 40000;
    u_mem.hold_response(first_burst + ImageBursts - 1, release_cycle - 1 - (now() - u_mem.cycle));
    while (now() + 2 < release_cycle) @(posedge clk);
    if (!model.swap_busy) begin
      fail("drain ended before its last response was released");
      return;
    end
    held_before = model.reg_held_swaps;
    markers_before = markers_seen;
    apb_write(RegCmd, 32'(1 << CmdSwap));
    if (drain_last_b_cycle != last_cmd_swap_cycle) begin
      fail($sformatf("last write response at cycle %0d, request at %0d; they were aimed at one cycle",
                     drain_last_b_cycle, last_cmd_swap_cycle));
    end
    wait_marker();
    if (markers_seen != markers_before + 1) fail("request in the drain-end cycle took no swap");
    if (model.reg_held_swaps != held_before) fail("model held the request of the drain-end cycle");
    wait_drain();
    expect_reg(RegHeldSwaps, model.reg_held_swaps, "HELD_SWAPS after a request at the drain end");
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS.SWAP_HELD after a request at the drain end",
               32'(1 << IntSwapHeld));
  endtask

  // Random rounds: configuration, gaps, backpressure, errors and enable
  // changes drawn per round, with swaps between rounds
  task automatic test_random_mix();
    top_cfg_t cfg;
    tb_zipf zipf;
    int unsigned rounds;
    int unsigned updates;
    int unsigned flows;
    int unsigned action;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 8;
    cfg = random_cfg(1 + rng.below(6), rng.chance(50));
    cfg.key_mask[32*rng.below(4)+:32] = rng.next();
    start(cfg);
    zipf = new(3000, 1.1);
    for (int unsigned round = 0; round < rounds; round++) begin
      set_gaps(rng.below(70), rng.below(70));
      u_sink.stall_percent = rng.below(60);
      u_mem.set_latency(1 + rng.below(20), 20 + rng.below(200));
      u_mem.set_stalls(rng.below(40), rng.below(40), rng.below(30));
      if (rng.chance(30)) begin
        u_mem.inject_slverr(u_mem.aw_count + rng.below(ImageBursts));
      end
      updates = 1000 + rng.below(5000);
      flows = 50 + rng.below(3000);
      note($sformatf("round %0d: %0d updates over %0d flows", round, updates, flows));
      for (int unsigned n = 0; n < updates; n++) begin
        int unsigned flow;
        flow = zipf.sample(rng.uniform()) % flows;
        push(rng.below(Lanes), flow_key(flow, 0) ^ {96'b0, 24'b0, 8'(rng.below(4))},
             16'(rng.chance(10) ? 0 : rng.below(3000)));
      end

      // One disturbance while the round streams in
      action = rng.below(4);
      cycles(200 + rng.below(1500));
      case (action)
        0: begin
          u_sink.hold = 1'b1;
          cycles(500 + rng.below(3000));
          u_sink.hold = 1'b0;
        end
        1: begin
          cfg = random_cfg(1 + rng.below(8), rng.chance(50));
          cfg.key_mask[32*rng.below(4)+:32] = rng.next() | rng.next();
          write_cfg(cfg);
        end
        2: begin
          set_ctrl(1'b0);
          cycles(rng.below(400));
          set_ctrl(1'b1);
        end
        default: ;
      endcase
      settle();
      check_counters();
      if (rng.chance(25)) begin
        apb_write(RegStallCycles + 12'(4 * rng.below(6)), 0);
        apb_write(RegIntStatus, 32'(rng.next()));
      end
      swap_and_drain();
      if (model.reg_drain_errors != 0) begin
        apb_write(RegIntStatus, 32'(1 << IntDrainErr));
      end
    end
  endtask

  // Random rounds with every clock gate held open by the test enable
  task automatic test_scan_enable();
    longint unsigned open_cycles;
    longint unsigned open_expected;
    test_en = 1'b1;
    note("test enable high from the first reset");
    test_random_mix();

    // Check that the test enable reached every gate on every edge so far
`ifndef TCMS_NETLIST
    @(negedge clk);
    open_cycles = tcms_enable_probe_pkg::gate_test_cycles;
    open_expected = tcms_enable_probe_pkg::gate_probes * now();
    note($sformatf(
         "test enable seen high by %0d gates in %0d cycles: %0d gate cycles of %0d",
         tcms_enable_probe_pkg::gate_probes,
         now(),
         open_cycles,
         open_expected
         ));
    if (tcms_enable_probe_pkg::gate_probes == 0) fail("no clock-gate probe is bound");
    if (open_cycles != open_expected) begin
      fail($sformatf("test enable low at a gate in %0d gate cycles", open_expected - open_cycles));
    end
`endif
  endtask

  task automatic test_filter_full();
    top_cfg_t cfg;
    logic [127:0] keys[80];
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    apb_write(RegIntEnable, 32'(1 << IntFilterEvict));
    foreach (keys[k]) keys[k] = rng.key();
    set_gaps(0, 0);
    for (int unsigned k = 0; k < 70; k++) begin
      push(0, keys[k], 16'h1);
    end
    settle();
    if (model.reg_evictions != 6) fail("model did not evict six entries");
    check_counters();
    if (irq !== 1'b1) fail("irq_o low after a filter eviction");
    for (int unsigned k = 0; k < 12; k++) begin
      push(k % Lanes, keys[k], 16'h1);
    end
    settle();
    for (int unsigned n = 0; n < 3000; n++) begin
      push(n % Lanes, keys[rng.below(80)], 16'h1);
    end
    settle();
    check_counters();
    swap_and_drain();
    for (int unsigned n = 0; n < 500; n++) begin
      push(n % Lanes, keys[rng.below(80)], 16'h1);
    end
    settle();
  endtask

  task automatic test_weight_zero();
    top_cfg_t cfg;
    logic [127:0] keys[16];
    cfg = random_cfg(10, 1'b1);
    start(cfg);
    foreach (keys[k]) keys[k] = rng.key();
    set_gaps(10, 10);
    for (int unsigned n = 0; n < 400; n++) begin
      push(n % Lanes, keys[rng.below(16)], 16'(rng.chance(60) ? 0 : rng.below(4)));
    end
    for (int unsigned n = 0; n < 100; n++) begin
      push(n % Lanes, rng.key(), 16'h0);
    end
    settle();
    check_counters();
    swap_and_drain();

    // Weight 0 on a key already above the threshold is a new candidate
    for (int unsigned n = 0; n < 30; n++) begin
      push(0, keys[0], 16'h1);
    end
    for (int unsigned k = 1; k < 70; k++) begin
      push(0, keys[k%16] ^ 128'(k), 16'd20);
    end
    for (int unsigned n = 0; n < 10; n++) begin
      push(n % Lanes, keys[0], 16'h0);
    end
    settle();
  endtask

  task automatic test_apb_regs();
    top_cfg_t cfg;
    logic [31:0] build;
    logic [31:0] data;
    logic [11:0] unmapped[$];
    check_first_cycle = 1'b1;
    reset_block();

    // Identity and reset values
    build = {16'(BlockVersion), 3'b0, 5'(IndexWidth), 4'(NumRows), 4'(Lanes)};
    expect_reg(RegId, BlockId, "ID");
    expect_reg(RegBuild, build, "BUILD");
    expect_reg(RegCtrl, 0, "CTRL");
    expect_reg(RegIntStatus, 0, "INT_STATUS");
    expect_reg(RegIntEnable, 0, "INT_ENABLE");
    expect_reg(RegEpoch, 0, "EPOCH");
    expect_reg(RegPeriod, PeriodMin, "PERIOD");
    expect_reg(RegThreshold, 0, "THRESHOLD");
    expect_reg(RegMode, 0, "MODE");
    for (int unsigned n = 0; n < 4; n++) begin
      expect_reg(RegKeyMask0 + 12'(4 * n), 32'hFFFF_FFFF, "KEY_MASK");
      expect_reg(RegSeed0 + 12'(4 * n), 0, "SEED");
    end
    for (logic [11:0] addr = RegDrainBaseLo; addr <= RegLastEpoch; addr += 4) begin
      expect_reg(addr, 0, "drain register");
    end
    for (logic [11:0] addr = RegUpdates; addr <= RegDrainErrors; addr += 4) begin
      expect_reg(addr, 0, "counter");
    end
    expect_reg(RegStatus, 32'h40, "STATUS after the clear", 32'hFF);

    // Read-write and pending registers read back what was written
    apb_write(RegIntEnable, 32'hFFFF_FFFF);
    expect_reg(RegIntEnable, 32'h1F, "INT_ENABLE", 32'h1F);
    apb_write(RegIntEnable, 0);
    cfg = random_cfg(32'hCAFE_F00D, 1'b1);
    cfg.key_mask = {rng.next(), rng.next(), rng.next(), rng.next()};
    write_cfg(cfg, 1'b0);
    expect_reg(RegThreshold, cfg.threshold, "THRESHOLD");
    expect_reg(RegMode, 1, "MODE", 32'h1);
    for (int unsigned n = 0; n < 4; n++) begin
      expect_reg(RegKeyMask0 + 12'(4 * n), cfg.key_mask[32*n+:32], "KEY_MASK");
      expect_reg(RegSeed0 + 12'(4 * n), cfg.seed[n], "SEED");
    end
    apb_write(RegDrainBaseLo, 32'hFFFF_FFFF);
    expect_reg(RegDrainBaseLo, 32'hFFFF_F000, "DRAIN_BASE_LO");
    apb_write(RegDrainBaseHi, 32'h8765_4321);
    expect_reg(RegDrainBaseHi, 32'h8765_4321, "DRAIN_BASE_HI");
    apb_write(RegDrainBaseLo, 0);
    apb_write(RegDrainBaseHi, 0);

    // PERIOD stores the nearest limit
    apb_write(RegPeriod, 0);
    expect_reg(RegPeriod, PeriodMin, "PERIOD below its range");
    apb_write(RegPeriod, 32'hFFFF_FFFF);
    expect_reg(RegPeriod, PeriodMax, "PERIOD above its range");
    apb_write(RegPeriod, 1234567);
    expect_reg(RegPeriod, 1234567, "PERIOD in range");
    apb_write(RegPeriod, PeriodMin);

    // Address bits [1:0] are ignored
    apb_write(RegThreshold + 12'h3, 32'h0000_0777);
    expect_reg(RegThreshold + 12'h1, 32'h0000_0777, "THRESHOLD through an unaligned address");

    // Read-only registers ignore writes, CMD reads without error
    apb_write(RegId, 0);
    apb_write(RegBuild, 0);
    apb_write(RegEpoch, 32'h55);
    apb_write(RegLastEpoch, 32'h55);
    apb_write(RegDrainErrAddrLo, 32'h55);
    apb_write(RegStatus, 32'hFF);
    expect_reg(RegId, BlockId, "ID after a write");
    expect_reg(RegBuild, build, "BUILD after a write");
    expect_reg(RegEpoch, 0, "EPOCH after a write");
    expect_reg(RegLastEpoch, 0, "LAST_EPOCH after a write");
    expect_reg(RegDrainErrAddrLo, 0, "DRAIN_ERR_ADDR_LO after a write");
    apb_read(RegCmd, data);

    // Unmapped addresses fail, read 0 and change nothing
    unmapped.push_back(12'h02C);
    unmapped.push_back(12'h064);
    unmapped.push_back(12'h07C);
    unmapped.push_back(12'h09C);
    unmapped.push_back(12'h100);
    unmapped.push_back(12'hFFC);
    for (int unsigned n = 0; n < 10; n++) begin
      logic [11:0] addr;
      addr = 12'(rng.next());
      if (!reg_mapped(addr)) unmapped.push_back(addr);
    end
    foreach (unmapped[n]) begin
      apb_unmapped(1'b0, unmapped[n], 0);
      apb_unmapped(1'b1, unmapped[n], 32'hFFFF_FFFF);
    end
    expect_reg(RegCtrl, 0, "CTRL after unmapped writes");
    expect_reg(RegThreshold, 32'h777, "THRESHOLD after unmapped writes");
    expect_reg(RegPeriod, PeriodMin, "PERIOD after unmapped writes");
    expect_reg(RegIntEnable, 0, "INT_ENABLE after unmapped writes");

    // Counters clear on write, also in a cycle in which they count
    cfg = random_cfg(0, 1'b0);
    write_cfg(cfg);
    set_ctrl(1'b1);
    for (int unsigned n = 0; n < 30; n++) push(0, rng.key(), 16'h1);
    settle();
    expect_reg(RegUpdates, 30, "UPDATES");
    apb_write(RegUpdates, 32'h1234);
    expect_reg(RegUpdates, 0, "UPDATES after a clearing write");
    set_gaps(0, 0);
    fork
      apb_write(RegUpdates, 0);
      begin
        @(negedge clk);
        push(0, rng.key(), 16'h1);
      end
    join
    cycles(8);
    note($sformatf("clearing write and update in one cycle: model UPDATES %0d", model.reg_updates));
    check_counters();
  endtask

  task automatic test_irq();
    top_cfg_t cfg;
    logic [127:0] keys[70];
    cfg = random_cfg(1, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    foreach (keys[k]) keys[k] = rng.key();

    // Each source alone raises irq_o only through its enable
    for (int unsigned bit_index = 0; bit_index < IntBits; bit_index++) begin
      apb_write(RegIntEnable, 32'(1 << bit_index));
      apb_write(RegIntStatus, 32'h1F);
      check_counters();
      case (bit_index)
        IntDrainDone, IntSwap: swap_and_drain();
        IntDrainErr: begin
          u_mem.inject_slverr(u_mem.aw_count + 17);
          swap_and_drain();
        end
        IntFilterEvict: begin
          foreach (keys[k]) push(0, keys[k], 16'h1);
          settle();
        end
        IntSwapHeld: begin
          apb_write(RegCmd, 32'(1 << CmdSwap));
          wait_marker();
          cycles(100);
          apb_write(RegCmd, 32'(1 << CmdSwap));
          wait_drain();
          wait_drain();
        end
        default: ;
      endcase
      cycles(10);
      check_counters();
      if (irq !== 1'b1)
        fail($sformatf("irq_o low with INT_STATUS bit %0d set and enabled", bit_index));
      apb_write(RegIntStatus, 32'(1 << bit_index));
      cycles(4);
      check_counters();
    end

    // A clear in the marker cycle leaves INT_STATUS.SWAP set
    apb_write(RegIntEnable, 32'(1 << IntSwap));
    apb_write(RegIntStatus, 32'h1F);
    calibrate_tick_delay();
    apb_write(RegIntStatus, 32'h1F);
    if (tick_marker_delay >= 2) begin
      fork
        tick_pulse();
        begin
          cycles(tick_marker_delay - 1);
          apb_write(RegIntStatus, 32'(1 << IntSwap));
        end
      join
      wait_marker();
      if (last_marker_cycle != last_tick_edge_cycle + tick_marker_delay) begin
        fail("marker did not come at the calibrated cycle");
      end
      wait_drain();
      check_counters();
    end
    apb_write(RegIntEnable, 0);
    cycles(2);
    if (irq !== 1'b0) fail("irq_o high with INT_ENABLE at 0");
  endtask

  // ------------------------------------------------------------------
  // Epoch configuration, timer, held swaps and interrupt rules
  // ------------------------------------------------------------------

  localparam int unsigned SplitKeys = 48;
  localparam int unsigned PeriodStep = 777;
  localparam int unsigned UpperPeriodWindow = 250000;

  logic            [127:0] split_keys[SplitKeys];
  longint unsigned         apb_done_cycle = 0;

  // Record the access phase of every completed transfer
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready) begin
      apb_done_cycle = now();
    end
  end

  // Keys that differ in a few bits of one word, so masks merge some of them
  task automatic split_traffic(int unsigned count);
    logic [127:0] noise;
    for (int unsigned n = 0; n < count; n++) begin
      noise = 128'(rng.next() & 32'h0F0F_0F0F) << (32 * rng.below(4));
      push(rng.below(Lanes), split_keys[rng.below(SplitKeys)] ^ (rng.chance(30) ? noise : '0),
           16'(1 + rng.below(40)));
    end
  endtask

  // Request a swap from one source and wait for its marker
  task automatic split_swap(int unsigned source);
    case (source)
      0: begin
        note("swap by CMD.SWAP");
        apb_write(RegCmd, 32'(1 << CmdSwap));
        wait_marker();
      end
      1: begin
        note("swap by epoch_tick_i");
        tick_pulse();
        wait_marker();
      end
      default: begin
        // Keep the lanes empty, so the marker is the only cycle with ready low
        note("swap by the epoch timer");
        wait_lanes_empty();
        cycles(64);
        marker_watch = 1'b1;
        marker_watch_from = now();
        set_ctrl(1'b1, 1'b1, 1'b1);
        wait_marker(3 * PeriodMin);
        set_ctrl(1'b1, 1'b0, 1'b1);
      end
    endcase
  endtask

  // Half of the key mask before a swap without CMD.APPLY, the rest after it
  task automatic test_cfg_split_apply();
    top_cfg_t    old_cfg;
    top_cfg_t    new_cfg;
    int unsigned first_word;
    int unsigned word;
    old_cfg = random_cfg(3, 1'b0);
    old_cfg.key_mask[63:32] = rng.next() | 32'hF0F0_F0F0;
    start(old_cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_cmd_delay();
    calibrate_tick_delay();
    apb_write(RegPeriod, PeriodMin);
    foreach (split_keys[k]) split_keys[k] = rng.key();
    set_gaps(40, 60);

    for (int unsigned round = 0; round < 3; round++) begin
      new_cfg = random_cfg(2 + rng.below(4), rng.chance(50));
      for (int unsigned n = 0; n < 4; n++) begin
        new_cfg.key_mask[32*n+:32] = rng.next() | 32'hF0F0_F0F0;
      end
      first_word = (2 * round + round / 2) % 4;
      note($sformatf("round %0d: KEY_MASK%0d and KEY_MASK%0d before the swap", round, first_word,
                     (first_word + 1) % 4));
      split_traffic(1500);

      // Write two mask words and the seeds, then swap without CMD.APPLY
      for (int unsigned n = 0; n < 2; n++) begin
        word = (first_word + n) % 4;
        apb_write(RegKeyMask0 + 12'(4 * word), new_cfg.key_mask[32*word+:32]);
      end
      for (int unsigned n = 0; n < 4; n++) begin
        apb_write(RegSeed0 + 12'(4 * n), new_cfg.seed[n]);
      end
      expect_reg(RegStatus, 32'h0, "STATUS.APPLY_PENDING before CMD.APPLY",
                 32'(1 << StatusApplyPending));
      split_swap(round);
      if (model.cfg !== old_cfg) fail("model changed its configuration at a swap without CMD.APPLY");
      for (int unsigned n = 0; n < 2; n++) begin
        word = (first_word + n) % 4;
        expect_reg(RegKeyMask0 + 12'(4 * word), new_cfg.key_mask[32*word+:32],
                   "KEY_MASK written before the swap");
      end

      // Count on the old set while the rest of the new one is written
      split_traffic(1500);
      cycles(200);
      for (int unsigned n = 2; n < 4; n++) begin
        word = (first_word + n) % 4;
        apb_write(RegKeyMask0 + 12'(4 * word), new_cfg.key_mask[32*word+:32]);
      end
      apb_write(RegMode, {31'b0, new_cfg.byte_mode});
      apb_write(RegThreshold, new_cfg.threshold);
      apb_write(RegCmd, 32'(1 << CmdApply));
      expect_reg(RegStatus, 32'(1 << StatusApplyPending), "STATUS.APPLY_PENDING after CMD.APPLY",
                 32'(1 << StatusApplyPending));
      split_traffic(1500);
      wait_drain();

      // The next marker applies the whole set
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
      if (model.cfg !== new_cfg) fail("model did not take the whole pending set at the marker");
      expect_reg(RegStatus, 32'h0, "STATUS.APPLY_PENDING after the marker",
                 32'(1 << StatusApplyPending));
      split_traffic(2000);
      settle();
      wait_drain();
      check_counters();
      old_cfg = new_cfg;
    end
  endtask

  // Wait for a timer marker with the lanes empty
  task automatic timer_marker(output longint unsigned marker_cycle);
    wait_drain();
    marker_watch = 1'b1;
    marker_watch_from = now();
    wait_marker(3 * PeriodMin);
    marker_cycle = last_marker_cycle;
  endtask

  // Timer spacing follows PERIOD and its limits, a command marker restarts it
  task automatic test_timer_period();
    top_cfg_t        cfg;
    longint unsigned previous;
    longint unsigned current;
    longint unsigned base_spacing;
    longint unsigned command_marker;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    for (int unsigned n = 0; n < 2000; n++) begin
      push(n % Lanes, random_key_from(500, 23), 16'h1);
    end
    settle();

    // Find the spacing at the lower limit
    apb_write(RegPeriod, PeriodMin);
    marker_watch = 1'b1;
    marker_watch_from = now();
    set_ctrl(1'b1, 1'b1, 1'b0);
    wait_marker(3 * PeriodMin);
    previous = last_marker_cycle;
    timer_marker(current);
    base_spacing = current - previous;
    note($sformatf("timer markers %0d cycles apart at PERIOD %0d", base_spacing, PeriodMin));
    if (base_spacing + 1 < PeriodMin) begin
      fail($sformatf("timer markers %0d cycles apart, below PERIOD %0d", base_spacing, PeriodMin));
    end

    // Raise PERIOD by a step right after a marker
    previous = current;
    apb_write(RegPeriod, PeriodMin + PeriodStep);
    timer_marker(current);
    note($sformatf("timer markers %0d cycles apart at PERIOD %0d", current - previous,
                   PeriodMin + PeriodStep));
    if (current - previous != base_spacing + PeriodStep) begin
      fail($sformatf("timer markers %0d cycles apart at PERIOD %0d, expected %0d",
                     current - previous, PeriodMin + PeriodStep, base_spacing + PeriodStep));
    end

    // A write below the range counts the lower limit
    previous = current;
    apb_write(RegPeriod, 32'd5);
    expect_reg(RegPeriod, PeriodMin, "PERIOD after a write below its range");
    timer_marker(current);
    if (current - previous != base_spacing) begin
      fail($sformatf("timer markers %0d cycles apart after PERIOD was written 5, expected %0d",
                     current - previous, base_spacing));
    end

    // A command marker restarts the count
    wait_drain();
    cycles(4000 + rng.below(4000));
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    command_marker = last_marker_cycle;
    note($sformatf("command marker %0d cycles after the timer marker", command_marker - current));
    timer_marker(current);
    if (current - command_marker != base_spacing) begin
      fail($sformatf("timer marker %0d cycles after a command marker, expected %0d",
                     current - command_marker, base_spacing));
    end

    // No timer swap while CTRL.ENABLE is 0, nor with CTRL.TIMER_EN 0
    set_ctrl(1'b0, 1'b1, 1'b0);
    wait_drain();
    note("timer on with CTRL.ENABLE 0");
    cycles(5 * PeriodMin / 2);
    expect_reg(RegEpoch, model.epoch, "EPOCH after the timer ran with CTRL.ENABLE 0");
    set_ctrl(1'b0);
    set_ctrl(1'b1);
    note("CTRL.ENABLE 1 with the timer off");
    cycles(5 * PeriodMin / 2);
    expect_reg(RegEpoch, model.epoch, "EPOCH after CTRL.ENABLE ran with the timer off");

    // A write above the range counts the upper limit, far beyond this window
    apb_write(RegPeriod, 32'hFFFF_FFFF);
    expect_reg(RegPeriod, PeriodMax, "PERIOD after a write above its range");
    set_ctrl(1'b1, 1'b1, 1'b0);
    note($sformatf("timer on at PERIOD %0d for %0d cycles", PeriodMax, UpperPeriodWindow));
    cycles(UpperPeriodWindow);
    set_ctrl(1'b1);
    expect_reg(RegEpoch, model.epoch, "EPOCH with PERIOD at its upper limit");
    check_counters();
  endtask

  // Held swap under traffic: flag, interrupt, counter and the cycle it starts
  task automatic test_swap_held();
    top_cfg_t        cfg;
    tb_zipf          zipf;
    logic     [31:0] status;
    int unsigned     markers_before;
    longint unsigned wait_start;
    int unsigned     drains_before;
    bit              accepted_after_end;
    cfg = random_cfg(6, 1'b0);
    start(cfg);
    set_ctrl(1'b1, 1'b0, 1'b1);
    calibrate_cmd_delay();
    calibrate_tick_delay();
    apb_write(RegIntEnable, 32'(1 << IntSwapHeld));
    apb_write(RegIntStatus, 32'h1F);
    u_mem.set_latency(150, 250);
    zipf = new(4000, 1.1);

    // One lane at full rate, below what the block sustains
    set_gaps(0, 100);
    for (int unsigned n = 0; n < 90000; n++) begin
      push(0, flow_key(zipf.sample(rng.uniform()), 24), 16'h1);
    end
    wait_accepted(accepted_total + 2000);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    cycles(1000);
    apb_read(RegStatus, status);
    if (!status[StatusSwapBusy] || !status[StatusDraining] || status[StatusHeld]) begin
      fail($sformatf("STATUS 0x%02h during a drain with nothing held", status[7:0]));
    end
    expect_reg(RegHeldSwaps, 0, "HELD_SWAPS before any held request");
    if (irq !== 1'b0) fail("irq_o high before a swap was held");

    // Hold one request, then merge a tick and a command into it
    apb_write(RegCmd, 32'(1 << CmdSwap));
    apb_read(RegStatus, status);
    if (!status[StatusHeld]) fail("STATUS.HELD not set by a request during the drain");
    expect_reg(RegHeldSwaps, 1, "HELD_SWAPS after one held request");
    expect_reg(RegIntStatus, 32'(1 << IntSwapHeld), "INT_STATUS.SWAP_HELD after a held request",
               32'(1 << IntSwapHeld));
    if (irq !== 1'b1) fail("irq_o low with INT_STATUS.SWAP_HELD set and enabled");
    tick_pulse();
    apb_write(RegCmd, 32'(1 << CmdSwap));
    expect_reg(RegHeldSwaps, 3, "HELD_SWAPS after two merged requests");

    // Clear the counter while held, then merge one more
    apb_write(RegHeldSwaps, 32'hFFFF_FFFF);
    expect_reg(RegHeldSwaps, 0, "HELD_SWAPS after a clearing write");
    apb_write(RegCmd, 32'(1 << CmdSwap));
    expect_reg(RegHeldSwaps, 1, "HELD_SWAPS after a merge that follows the clear");
    if (model.reg_held_swaps != 1) fail("model HELD_SWAPS is not 1");
    if (!model.swap_busy) fail("drain ended before the held requests were made");

    // The held swap starts in the cycle after the last write response
    markers_before = markers_seen;
    drains_before = drains_done;
    accepted_after_end = 1'b0;
    wait_start = now();
    while (markers_seen == markers_before) begin
      @(posedge clk);
      after_monitor();
      if (drains_done != drains_before && now() == drain_last_b_cycle + 1 &&
          last_accept_cycle == now()) begin
        accepted_after_end = 1'b1;
      end
      if (now() > wait_start + 400000) begin
        fail("held swap never started");
        break;
      end
    end
    cycles(8);
    after_monitor();
    if (markers_seen != markers_before + 1) begin
      fail($sformatf("%0d markers for one held swap", markers_seen - markers_before));
    end
    note($sformatf("last write response in cycle %0d, held marker in cycle %0d",
                   drain_last_b_cycle, last_marker_cycle));
    if (last_marker_cycle != drain_last_b_cycle + 1) begin
      fail($sformatf(
           "held swap started %0d cycles after the last write response, expected in the next cycle%s",
           last_marker_cycle - drain_last_b_cycle,
           accepted_after_end ? ", and an update was accepted in the old epoch in that cycle" : ""));
    end
    if (u_lane0.queued() == 0) fail("traffic stopped before the held swap started");
    apb_read(RegStatus, status);
    if (!status[StatusSwapBusy] || status[StatusHeld]) begin
      fail($sformatf("STATUS 0x%02h after the held swap started", status[7:0]));
    end
    expect_reg(RegHeldSwaps, 1, "HELD_SWAPS after the held swap started");
    expect_reg(RegIntStatus, 32'(1 << IntSwapHeld), "INT_STATUS.SWAP_HELD after the held swap",
               32'(1 << IntSwapHeld));

    // Clear the flag, which lowers irq_o
    apb_write(RegIntStatus, 32'(1 << IntSwapHeld));
    expect_reg(RegIntStatus, 32'h0, "INT_STATUS.SWAP_HELD after its clear", 32'(1 << IntSwapHeld));
    cycles(2);
    if (irq !== 1'b0) fail("irq_o high after INT_STATUS.SWAP_HELD was cleared");
    u_mem.set_latency(1, 40);
    settle();
    wait_drain();
    check_counters();
  endtask

  // Aim one register write at the cycle of a drain's last write response
  task automatic write_at_drain_end(longint unsigned first_burst, logic [11:0] addr,
                                    logic [31:0] data, string name, int unsigned offset = 0);
    longint unsigned release_cycle;
    after_monitor();
    release_cycle = now() + 40000;
    u_mem.hold_response(first_burst + ImageBursts - 1, release_cycle - 1 - (now() - u_mem.cycle));
    while (now() + 2 < release_cycle + offset) @(posedge clk);
    if (!model.swap_busy && offset == 0) begin
      fail("drain ended before its last response was released");
      return;
    end
    apb_write(addr, data);
    note($sformatf("%s write in cycle %0d, last write response in cycle %0d", name,
                   apb_done_cycle, drain_last_b_cycle));
    if (drain_last_b_cycle + offset != apb_done_cycle) begin
      fail($sformatf("%s write in cycle %0d, last write response in cycle %0d; they were %0d apart",
                     name, apb_done_cycle, drain_last_b_cycle, offset));
    end
  endtask

  // INT_STATUS is set, masked and cleared bit by bit; irq_o follows
  task automatic test_irq_rules();
    top_cfg_t        cfg;
    longint unsigned first_burst;
    logic     [63:0] first_error;
    cfg = random_cfg(4, 1'b0);
    start(cfg);
    for (int unsigned n = 0; n < 2000; n++) begin
      push(n % Lanes, random_key_from(40, 25), 16'h1);
    end
    settle();

    // Events set their bits with INT_ENABLE at 0
    swap_and_drain();
    check_counters();
    if (int_status_q != IntBits'((1 << IntDrainDone) | (1 << IntSwap))) begin
      fail("model INT_STATUS is not DRAIN_DONE and SWAP after a drain");
    end
    if (irq !== 1'b0) fail("irq_o high with INT_ENABLE at 0");

    // Enabling a set bit raises irq_o, enabling a clear one does not
    apb_write(RegIntEnable, 32'(1 << IntFilterEvict));
    cycles(2);
    if (irq !== 1'b0) fail("irq_o high with only a clear bit enabled");
    apb_write(RegIntEnable, 32'(1 << IntDrainDone));
    cycles(2);
    if (irq !== 1'b1) fail("irq_o low after enabling a set bit");
    apb_write(RegIntEnable, 32'h0);
    cycles(2);
    if (irq !== 1'b0) fail("irq_o high after INT_ENABLE was cleared");
    check_counters();

    // Writes of zeros, of clear bits and of bits above the field change nothing
    apb_write(RegIntEnable, 32'h1F);
    apb_write(RegIntStatus, 32'h0);
    apb_write(RegIntStatus, 32'hFFFF_FFE0);
    apb_write(RegIntStatus, 32'((1 << IntDrainErr) | (1 << IntFilterEvict) | (1 << IntSwapHeld)));
    check_counters();
    if (irq !== 1'b1) fail("irq_o low after clears of bits that were not set");

    // One cleared bit leaves irq_o high through the other
    apb_write(RegIntStatus, 32'(1 << IntDrainDone));
    cycles(2);
    if (irq !== 1'b1) fail("irq_o low with INT_STATUS.SWAP still set");
    apb_write(RegIntStatus, 32'(1 << IntSwap));
    check_counters();
    if (irq !== 1'b0) fail("irq_o high with INT_STATUS clear");

    // A clear in the cycle of the last, failing response keeps both bits
    apb_write(RegIntStatus, 32'h1F);
    for (int unsigned n = 0; n < 1000; n++) begin
      push(n % Lanes, random_key_from(40, 26), 16'h1);
    end
    settle();
    first_burst = u_mem.aw_count;
    u_mem.inject_slverr(first_burst + ImageBursts - 1);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    write_at_drain_end(first_burst, RegIntStatus, 32'((1 << IntDrainDone) | (1 << IntDrainErr)),
                       "INT_STATUS");
    wait_drain();
    check_counters();
    expect_reg(RegIntStatus, 32'((1 << IntDrainDone) | (1 << IntDrainErr)),
               "INT_STATUS after a clear in the cycle of its events",
               32'((1 << IntDrainDone) | (1 << IntDrainErr)));
    first_error = drain_base_used + 64'((ImageBursts - 1) * BurstBytes);
    expect_reg(RegDrainErrAddrLo, first_error[31:0], "DRAIN_ERR_ADDR_LO of the last burst");

    // A counter clear in the cycle of a failing response; the first address stays
    apb_write(RegDrainBaseLo, 32'h0004_0000);
    first_burst = u_mem.aw_count;
    u_mem.inject_slverr(first_burst + ImageBursts - 1);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    write_at_drain_end(first_burst, RegDrainErrors, 32'h1, "DRAIN_ERRORS");
    wait_drain();
    check_counters();
    expect_reg(RegDrainErrors, 0, "DRAIN_ERRORS after a clear in the cycle of an error");
    expect_reg(RegDrainErrAddrLo, first_error[31:0], "DRAIN_ERR_ADDR_LO while DRAIN_ERR stays set");
    expect_reg(RegStatus, 32'(1 << StatusImageBad), "STATUS.IMAGE_BAD", 32'(1 << StatusImageBad));

    // The same clear one cycle after the failing response
    apb_write(RegDrainBaseLo, 32'h0008_0000);
    first_burst = u_mem.aw_count;
    u_mem.inject_slverr(first_burst + ImageBursts - 1);
    apb_write(RegCmd, 32'(1 << CmdSwap));
    wait_marker();
    write_at_drain_end(first_burst, RegDrainErrors, 32'h1, "DRAIN_ERRORS", 1);
    wait_drain();
    check_counters();
    expect_reg(RegDrainErrors, 0, "DRAIN_ERRORS after a clear in the cycle after an error");
  endtask

  // ------------------------------------------------------------------
  // Measurements
  // ------------------------------------------------------------------

  task automatic run_throughput(bit zipf_keys);
    top_cfg_t cfg;
    tb_zipf zipf;
    longint unsigned total;
    longint unsigned span;
    longint unsigned writes_start;
    longint unsigned updates_measured;
    longint unsigned next_note;
    real rate;
    real limit;
    real writes_per_update;
    if (!$value$plusargs("updates=%d", total)) total = 1000000;
    cfg = random_cfg(0, 1'b0);
    start(cfg, 1'b0);
    writes_start = nonzero_writes_at_reset;
    if (zipf_keys) begin
      zipf = new(100000, 1.1);
    end
    note($sformatf(
         "loading %0d updates, %s keys",
         total,
         zipf_keys ? "Zipf 1.1 over 100,000 flows" : "uniform over 1,000,000 flows"
         ));
    set_gaps(0, 0);
    for (longint unsigned n = 0; n < total; n++) begin
      int unsigned flow;
      flow = zipf_keys ? zipf.sample(rng.uniform()) : rng.below(1000000);
      push(int'(n % Lanes), flow_key(flow, 0), 16'h1);
    end
    accepted_total = 0;
    set_ctrl(1'b1);
    next_note = 100000;
    while (accepted_total < total) begin
      cycles(1000);
      if (accepted_total >= next_note) begin
        note($sformatf("%0d updates accepted", accepted_total));
        next_note += 100000;
      end
    end
    updates_measured = model.updates_in_epoch;
    span = last_accept_cycle - first_accept_cycle + 1;
    rate = real'(accepted_total) / real'(span);
    limit = (Lanes > 1) ? ThroughputLarge : ThroughputSmall;
    note($sformatf(
         "FIGURE updates per cycle %0.4f (%0d updates in %0d cycles), limit at least %0.2f",
         rate,
         accepted_total,
         span,
         limit
         ));
    if (rate < limit) fail($sformatf("throughput %0.4f below %0.2f", rate, limit));
    settle();
    swap_and_drain();
    writes_per_update = real'(tcms_enable_probe_pkg::ram_nonzero_writes - writes_start) /
        real'(updates_measured);
    note($sformatf(
         "FIGURE write enables per update %0.4f (%0d writes), limit at most %0.2f%s",
         writes_per_update,
         tcms_enable_probe_pkg::ram_nonzero_writes - writes_start,
         WritesPerUpdateLimit,
         zipf_keys && Lanes > 1 ? "" : " (informative here)"
         ));
    if (zipf_keys && Lanes > 1 && writes_per_update > WritesPerUpdateLimit) begin
      fail($sformatf(
           "write enables per update %0.4f above %0.2f", writes_per_update, WritesPerUpdateLimit));
    end
  endtask

  function automatic longint unsigned enable_total();
    return tcms_enable_probe_pkg::ram_reads + tcms_enable_probe_pkg::ram_writes +
        tcms_enable_probe_pkg::ram_clears + tcms_enable_probe_pkg::pipe_enables;
  endfunction

  // No RAM, pipeline or clock-gate enable in a window that starts 32 cycles after activity
  task automatic idle_window(int unsigned length, string label);
    longint unsigned quiet_from;
    longint unsigned enables_start;
    longint unsigned enables_end;
    longint unsigned gates_start;
    longint unsigned gates_end;
    quiet_from = (last_accept_cycle > drain_last_b_cycle) ? last_accept_cycle : drain_last_b_cycle;
    quiet_from += IdleAfterCycles;
    while (now() < quiet_from) @(posedge clk);
    @(negedge clk);
    enables_start = enable_total();
    gates_start   = tcms_enable_probe_pkg::gate_enables;
    cycles(length);
    @(negedge clk);
    enables_end = enable_total();
    gates_end   = tcms_enable_probe_pkg::gate_enables;
    note($sformatf(
         "FIGURE idle %s: %0d enables in %0d cycles from %0d cycles after the last activity, limit 0",
         label,
         enables_end - enables_start,
         length,
         IdleAfterCycles
         ));
    note($sformatf(
         "FIGURE idle %s: %0d clock-gate enables over %0d gates in %0d cycles, limit 0",
         label,
         gates_end - gates_start,
         tcms_enable_probe_pkg::gate_probes,
         length
         ));
    if (enables_end != enables_start)
      fail($sformatf("idle %s: %0d enables", label, enables_end - enables_start));
    if (tcms_enable_probe_pkg::gate_probes == 0) fail("no clock-gate probe is bound");
    if (gates_end != gates_start)
      fail($sformatf("idle %s: %0d clock-gate enables", label, gates_end - gates_start));
  endtask

  task automatic test_idle();
    top_cfg_t cfg;
    longint unsigned next_timer;
    cfg = random_cfg(5, 1'b0);
    start(cfg);
    u_mem.set_latency(FixedLatency, FixedLatency);
    u_mem.set_stalls(0, 0, 0);
    for (int unsigned n = 0; n < 5000; n++) begin
      push(n % Lanes, random_key_from(500, 14), 16'h1);
    end
    settle();
    idle_window(2000, "after traffic");
    swap_and_drain();
    idle_window(2000, "after a drain");

    // Timer swap while idle, window until shortly before the next one
    apb_write(RegPeriod, PeriodMin);
    marker_watch = 1'b1;
    marker_watch_from = now();
    set_ctrl(1'b1, 1'b1, 1'b0);
    wait_marker(2 * PeriodMin);
    wait_drain();
    next_timer = last_marker_cycle + PeriodMin - TimerArmMargin;
    if (now() + IdleAfterCycles + 1000 > next_timer) begin
      fail("timer drain too long to leave an idle window");
    end else begin
      idle_window(int'(next_timer - now()) - IdleAfterCycles - 64, "after a timer swap");
    end
    set_ctrl(1'b1);
  endtask

  task automatic test_drain_cycles();
    top_cfg_t cfg;
    cfg = random_cfg(0, 1'b0);
    start(cfg);
    u_mem.set_latency(FixedLatency, FixedLatency);
    u_mem.set_stalls(0, 0, 0);
    for (int unsigned n = 0; n < 20000; n++) begin
      push(n % Lanes, random_key_from(100000, 15), 16'h1);
    end
    settle();
    swap_and_drain();
    note($sformatf(
         "FIGURE drain cycles %0d at %0d-cycle response latency, limit at most %0d",
         drain_cycles_last,
         FixedLatency,
         DrainCycleLimit
         ));
    if (drain_cycles_last > DrainCycleLimit) begin
      fail($sformatf("drain took %0d cycles, above %0d", drain_cycles_last, DrainCycleLimit));
    end
    swap_and_drain();
    note($sformatf(
         "FIGURE drain cycles of an empty image %0d, limit at most %0d",
         drain_cycles_last,
         DrainCycleLimit
         ));
    if (drain_cycles_last > DrainCycleLimit) fail("empty drain above the limit");
  endtask

  // Span of one fixed stream at full rate, with or without a swap in it
  task automatic stall_run(bit with_swap, int unsigned count, output longint unsigned span);
    top_cfg_t cfg;
    tb_random stream;
    cfg = reset_cfg();
    cfg.seed = {32'h1111_2222, 32'h3333_4444, 32'h5555_6666, 32'h7777_8888};
    start(cfg, 1'b0);
    if (with_swap) begin
      set_ctrl(1'b1);
      calibrate_cmd_delay();
      set_ctrl(1'b0);
    end
    stream = new(4242);
    set_gaps(0, 0);
    for (int unsigned n = 0; n < count; n++) begin
      push(n % Lanes, {stream.next(), stream.next(), stream.next(), stream.next()}, 16'h1);
    end
    accepted_total = 0;
    set_ctrl(1'b1);
    if (with_swap) begin
      wait_accepted(count / 2);
      apb_write(RegCmd, 32'(1 << CmdSwap));
      wait_marker();
    end
    wait_accepted(count);
    span = last_accept_cycle - first_accept_cycle + 1;
    settle();
    if (with_swap) begin
      wait_drain();
    end
  endtask

  task automatic test_swap_stall();
    longint unsigned plain_span;
    longint unsigned swap_span;
    longint signed stall;
    int unsigned count;
    count = 40000;
    stall_run(1'b0, count, plain_span);
    stall_run(1'b1, count, swap_span);
    stall = longint'(swap_span) - longint'(plain_span);
    note($sformatf(
         "FIGURE swap stall %0d cycles (stream of %0d updates: %0d cycles without a swap, %0d with one), limit at most %0d",
         stall,
         count,
         plain_span,
         swap_span,
         SwapStallLimit
         ));
    if (stall > SwapStallLimit) fail($sformatf("swap stall %0d above %0d", stall, SwapStallLimit));
  endtask

  // ------------------------------------------------------------------
  // Model self-check against zlib and the check values
  // ------------------------------------------------------------------

  // Row hashes written by dv/tests/cases/gen_hash_vectors.py
  task automatic check_hash_vectors();
    int file;
    int fields;
    int vectors;
    string line;
    logic [127:0] key;
    word32_t seed;
    word32_t expected[MaxRows];
    file = $fopen("dv/tests/cases/hash_vectors.txt", "r");
    if (file == 0) begin
      fail("cannot open dv/tests/cases/hash_vectors.txt");
      return;
    end
    vectors = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      fields = $sscanf(line, "%h %h %h %h %h %h", key, seed, expected[0], expected[1], expected[2],
                       expected[3]);
      if (fields != 6) begin
        fail($sformatf("unreadable hash vector: %s", line));
        continue;
      end
      for (int unsigned r = 0; r < MaxRows; r++) begin
        if (row_hash(r, seed, key) != expected[r]) begin
          fail($sformatf(
               "row %0d hash of key %h seed %h is %h, vector file says %h",
               r,
               key,
               seed,
               row_hash(
                   r, seed, key
               ),
               expected[r]
               ));
        end
      end
      vectors++;
    end
    $fclose(file);
    if (vectors == 0) fail("no hash vectors read");
    note($sformatf("%0d hash vectors match", vectors));
  endtask

  task automatic check_hashes();
    logic [127:0] digits;
    logic [127:0] key;
    word32_t seed;
    digits = '0;
    for (int unsigned i = 0; i < 9; i++) digits[8*i+:8] = 8'h31 + 8'(i);
    if (tcms_crc_zlib(0, digits, 9) != 32'hCBF43926) fail("zlib CRC-32 check value");
    if (tcms_crc_bitwise(RowPoly[0], 0, digits, 9) != 32'hCBF43926) fail("CRC-32 check value");
    if (tcms_crc_bitwise(RowPoly[1], 0, digits, 9) != 32'hE3069283) fail("CRC-32C check value");
    if (crc_reflected(RowPoly[1], 0, digits, 9) != 32'hE3069283) fail("SV CRC-32C check value");
    for (int unsigned r = 0; r < MaxRows; r++) begin
      if (reflect32(RowPolyNormal[r]) != RowPoly[r]) fail($sformatf("row %0d polynomial table", r));
    end
    for (int unsigned n = 0; n < 2000; n++) begin
      key  = rng.key();
      seed = (n % 4 == 0) ? 0 : rng.next();
      if (tcms_crc_bitwise(RowPoly[0], seed, key, 16) != tcms_crc_zlib(seed, key, 16)) begin
        fail("row 0 bitwise CRC differs from zlib");
      end
      for (int unsigned r = 0; r < MaxRows; r++) begin
        if (tcms_crc_bitwise(
                RowPoly[r], seed, key, 16
            ) != tcms_crc_table(
                RowPoly[r], seed, key, 16
            ) || crc_reflected(
                RowPoly[r], seed, key, 16
            ) != tcms_crc_bitwise(
                RowPoly[r], seed, key, 16
            )) begin
          fail($sformatf("row %0d CRC forms disagree", r));
        end
      end
    end
    check_hash_vectors();
    note("hash self-check against zlib, the check values and the vector file done");
  endtask

  `include "tb_tcms_top_stress.svh"
  `include "tb_tcms_top_reports.svh"
  `include "tb_tcms_top_rules.svh"
  `include "tb_tcms_top_review.svh"
  `include "tb_tcms_top_resets.svh"

  // ------------------------------------------------------------------
  // Test selection and end checks
  // ------------------------------------------------------------------

  task automatic finish_test(bit final_drain);
    settle();
    if (final_drain && (model.updates_in_epoch != 0)) begin
      set_ctrl(1'b1, 1'b0, ctrl_q[CtrlTickEn]);
      swap_and_drain();
    end
    check_counters();
    if (model.violations != 0) begin
      fail($sformatf(
           "model bound checks: %0d violations, first: %s", model.violations, model.first_violation
           ));
    end
    if (model.expected_reports.size() != 0) begin
      fail($sformatf("%0d expected reports not received", model.expected_reports.size()));
    end
    tb_log::errors += u_apb.errors + u_mem.errors;
    note($sformatf(
         "%0d updates, %0d reports, %0d drains, %0d markers, %0d evictions",
         model.total_updates,
         reports_received,
         drains_done,
         markers_seen,
         model.total_evictions
         ));
  endtask


  // Run each test in a process of its own. A simulator that inlines tasks then builds one
  // process per test instead of a single process that holds every test.
  bit test_go = 1'b0;
  bit test_end = 1'b0;
  bit test_taken = 1'b0;

`define TCMS_TEST_PROCESS(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_taken = 1'b1; \
      CALL; \
      test_end = 1'b1; \
    end \
  end

  `TCMS_TEST_PROCESS("hash", begin end)
  `TCMS_TEST_PROCESS("smoke", test_smoke())
  `TCMS_TEST_PROCESS("same_keys", test_same_keys())
  `TCMS_TEST_PROCESS("gaps_backpressure", test_gaps_backpressure())
  `TCMS_TEST_PROCESS("partial_collision", test_partial_collision())
  `TCMS_TEST_PROCESS("swap_in_flight", test_swap_in_flight())
  `TCMS_TEST_PROCESS("saturation", test_saturation())
  `TCMS_TEST_PROCESS("slverr_reset", test_slverr_reset())
  `TCMS_TEST_PROCESS("reset_traffic", test_reset_traffic())
  `TCMS_TEST_PROCESS("cfg_marker", test_cfg_marker())
  `TCMS_TEST_PROCESS("swap_sources", test_swap_sources())
  `TCMS_TEST_PROCESS("filter_full", test_filter_full())
  `TCMS_TEST_PROCESS("weight_zero", test_weight_zero())
  `TCMS_TEST_PROCESS("cfg_split_apply", test_cfg_split_apply())
  `TCMS_TEST_PROCESS("timer_period", test_timer_period())
  `TCMS_TEST_PROCESS("swap_held", test_swap_held())
  `TCMS_TEST_PROCESS("irq_rules", test_irq_rules())
  `TCMS_TEST_PROCESS("apb_regs", test_apb_regs())
  `TCMS_TEST_PROCESS("irq", test_irq())
  `TCMS_TEST_PROCESS("throughput_uniform", run_throughput(1'b0))
  `TCMS_TEST_PROCESS("throughput_zipf", run_throughput(1'b1))
  `TCMS_TEST_PROCESS("idle", test_idle())
  `TCMS_TEST_PROCESS("drain_cycles", test_drain_cycles())
  `TCMS_TEST_PROCESS("swap_stall", test_swap_stall())
  `TCMS_TEST_PROCESS("random_mix", test_random_mix())
  `TCMS_TEST_PROCESS("scan_enable", test_scan_enable())
  `TCMS_TEST_PROCESS("stress", test_stress())
  `TCMS_TEST_PROCESS("rep_threshold_exact", test_rep_threshold_exact())
  `TCMS_TEST_PROCESS("rep_threshold_limits", test_rep_threshold_limits())
  `TCMS_TEST_PROCESS("rep_filter_boundary", test_rep_filter_boundary())
  `TCMS_TEST_PROCESS("rep_apply_rules", test_rep_apply_rules())
  `TCMS_TEST_PROCESS("rep_apply_rearm", test_rep_apply_rearm())
  `TCMS_TEST_PROCESS("rep_apply_weight_zero", test_rep_apply_weight_zero())
  `TCMS_TEST_PROCESS("rep_apply_held", test_rep_apply_held())
  `TCMS_TEST_PROCESS("rep_apply_rearm_clear", test_rep_apply_rearm_clear())
  `TCMS_TEST_PROCESS("rep_merge_interrupt", test_rep_merge_interrupt())
  `TCMS_TEST_PROCESS("rep_evict_race", test_rep_evict_race())
  `TCMS_TEST_PROCESS("rep_held_race", test_rep_held_race())
  `TCMS_TEST_PROCESS("rep_tuple_alias", test_rep_tuple_alias())
  `TCMS_TEST_PROCESS("rep_apply_drain_end", test_rep_apply_drain_end())
  `TCMS_TEST_PROCESS("rep_marker_same_key", test_rep_marker_same_key())
  `TCMS_TEST_PROCESS("rep_random", test_rep_random())
  `TCMS_TEST_PROCESS("rep_marker_wait_merge", test_rep_marker_wait_merge())
  `TCMS_TEST_PROCESS("rep_apply_offered", test_rep_apply_offered())
  `TCMS_TEST_PROCESS("rep_apply_reports_held", test_rep_apply_reports_held())
  `TCMS_TEST_PROCESS("rep_mask_words", test_rep_mask_words())
  `TCMS_TEST_PROCESS("rep_seed_rows", test_rep_seed_rows())
  `TCMS_TEST_PROCESS("rep_swap_busy_reports", test_rep_swap_busy_reports())
  `TCMS_TEST_PROCESS("rep_report_backpressure", test_rep_report_backpressure())
  `TCMS_TEST_PROCESS("rep_folds_status", test_rep_folds_status())

`undef TCMS_TEST_PROCESS

  initial begin
    wait (test_go);
    if (resets_test(test_name)) begin
      test_taken = 1'b1;
      test_resets(test_name);
      test_end = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name.substr(0, 5) == "rules_") begin
      test_taken = 1'b1;
      test_rules(test_name);
      test_end = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    if (test_name.substr(0, 6) == "review_") begin
      test_taken = 1'b1;
      test_review(test_name);
      test_end = 1'b1;
    end
  end

  initial begin
    wait (test_go);
    #1ps;
    if (!test_taken) begin
      fail($sformatf("unknown test %s", test_name));
      test_end = 1'b1;
    end
  end

  int unsigned tb_seed;

  initial begin
    model = new();
    if (!$value$plusargs("tb_seed=%d", tb_seed)) tb_seed = 31;
    rng = new(tb_seed);
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    note($sformatf(
         "test %s: %0d lanes, %0d rows of %0d counters", test_name, Lanes, NumRows, RowCounters));
    u_mem.set_latency(1, 40);
    u_mem.set_stalls(10, 10, 5);
    u_sink.stall_percent = 0;
    check_hashes();

    test_go = 1'b1;
    wait (test_end);
    if (test_name != "hash") begin
      finish_test(1'b1);
    end

    if (tb_log::errors == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $display("TEST FAILED: %s (%0d errors)", test_name, tb_log::errors);
    end
    $finish;
  end

endmodule

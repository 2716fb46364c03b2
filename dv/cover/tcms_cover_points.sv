// Test plan cover points

module tcms_cover_points
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    localparam int unsigned StreamKeyWidth = 128,
    localparam int unsigned RegWidth       = 32,
    localparam int unsigned TallyWidth     = 8
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic [    NumLanes-1:0]                     s_axis_tvalid_i,
    input logic [    NumLanes-1:0]                     s_axis_tready_o,
    input logic [    NumLanes-1:0][StreamKeyWidth-1:0] s_axis_tdata_i,
    input logic [    NumLanes-1:0][   WeightWidth-1:0] s_axis_tuser_i,
    input logic                                        m_axis_tvalid_o,
    input logic                                        m_axis_tready_i,
    input logic [ ReportWidth-1:0]                     m_axis_tdata_o,
    input logic [AxiAddrWidth-1:0]                     m_axi_awaddr_o,
    input logic                                        m_axi_awvalid_o,
    input logic                                        m_axi_awready_i,
    input logic [AxiDataWidth-1:0]                     m_axi_wdata_o,
    input logic                                        m_axi_wlast_o,
    input logic                                        m_axi_wvalid_o,
    input logic                                        m_axi_wready_i,
    input logic [             1:0]                     m_axi_bresp_i,
    input logic                                        m_axi_bvalid_i,
    input logic                                        m_axi_bready_o,
    input logic [ApbAddrWidth-1:0]                     paddr_i,
    input logic                                        psel_i,
    input logic                                        penable_i,
    input logic                                        pwrite_i,
    input logic [    RegWidth-1:0]                     pwdata_i,
    input logic [    RegWidth-1:0]                     prdata_o,
    input logic                                        pready_o,
    input logic                                        pslverr_o,
    input logic                                        epoch_tick_i,
    input logic                                        irq_o
);

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [TallyWidth-1:0] tally_t;

  `include "tcms_reg_map.svh"

  // Report fields
  localparam int unsigned EpochLsb = 160;

  // Other observation limits
  localparam tally_t FilterLimit = tally_t'(FilterEntries);
  localparam tally_t ClearDoneCycles = 8'd200;
  localparam tally_t RequestWindow = 8'd4;

  // APB transfers as they complete
  logic      apb_done;
  logic      apb_write;
  logic      apb_read;
  reg_addr_t apb_word;

  assign apb_done  = psel_i && penable_i && pready_o;
  assign apb_write = apb_done && pwrite_i;
  assign apb_read  = apb_done && !pwrite_i;
  assign apb_word  = {paddr_i[ApbAddrWidth-1:2], 2'b00};

  // Decode the writes the plan looks for
  logic ctrl_write;
  logic swap_write;
  logic apply_write;
  logic status_read;
  logic int_status_read;
  logic read_only_write;
  logic counter_write;
  logic counter_read;

  assign ctrl_write = apb_write && !pslverr_o && apb_word == RegCtrl;
  assign swap_write = apb_write && !pslverr_o && apb_word == RegCmd && pwdata_i[CmdSwap];
  assign apply_write = apb_write && !pslverr_o && apb_word == RegCmd && pwdata_i[CmdApply];
  assign status_read = apb_read && !pslverr_o && apb_word == RegStatus;
  assign int_status_read = apb_read && !pslverr_o && apb_word == RegIntStatus;
  assign read_only_write = apb_write && !pslverr_o &&
      (apb_word inside {RegId, RegBuild, RegStatus, RegEpoch, RegLastEpoch});
  assign counter_write = apb_write && !pslverr_o && apb_word >= RegUpdates &&
      apb_word <= RegDrainErrors;
  assign counter_read = apb_read && !pslverr_o && apb_word >= RegUpdates &&
      apb_word <= RegDrainErrors;

  // Stream handshakes
  logic [NumLanes-1:0] lane_accept;
  logic                lane_stall;
  logic                report_done;
  logic                byte_weight_zero;
  logic                byte_weight_max;

  assign lane_accept = s_axis_tvalid_i & s_axis_tready_o;
  assign lane_stall  = |(s_axis_tvalid_i & ~s_axis_tready_o);
  assign report_done = m_axis_tvalid_o && m_axis_tready_i;

  always_comb begin
    byte_weight_zero = 1'b0;
    byte_weight_max  = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (lane_accept[lane] && s_axis_tuser_i[lane] == '0) begin
        byte_weight_zero = 1'b1;
      end
      if (lane_accept[lane] && s_axis_tuser_i[lane] == '1) begin
        byte_weight_max = 1'b1;
      end
    end
  end

  // Drain handshakes
  logic aw_done;
  logic w_last_done;
  logic b_done;

  assign aw_done     = m_axi_awvalid_o && m_axi_awready_i;
  assign w_last_done = m_axi_wvalid_o && m_axi_wready_i && m_axi_wlast_o;
  assign b_done      = m_axi_bvalid_i && m_axi_bready_o;

  // Shadow the written control, mode and base registers
  logic   [             2:0] ctrl_q;
  logic                      byte_mode_q;
  logic   [AxiAddrWidth-1:0] drain_base_q;
  logic                      rst_q;
  logic                      stream_busy_q;
  tally_t                    since_reset_q;
  tally_t                    since_tick_q;
  logic                      tick_q;
  logic                      manual_request_q;
  logic                      drain_start;

  assign drain_start = aw_done && m_axi_awaddr_o == drain_base_q;

  // Mark the first reset. The shadows start unknown or random, so the reset
  // cover points wait until a reset has cleared them once.
  logic started_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b1;
    end
  end

  // Clear the shadows in reset. They use a synchronous clear so that a
  // cover point can still see the values of the cycle in which reset falls.
  always_ff @(posedge clk_i) begin
    rst_q         <= rst_ni;
    tick_q        <= epoch_tick_i;
    stream_busy_q <= rst_ni && |s_axis_tvalid_i;
    if (!rst_ni) begin
      ctrl_q           <= '0;
      byte_mode_q      <= 1'b0;
      drain_base_q     <= '0;
      since_reset_q    <= '0;
      since_tick_q     <= '1;
      manual_request_q <= 1'b0;
    end else begin
      if (ctrl_write) begin
        ctrl_q <= pwdata_i[2:0];
      end
      if (apb_write && apb_word == RegMode) begin
        byte_mode_q <= pwdata_i[0];
      end
      if (apb_write && apb_word == RegDrainBaseLo) begin
        drain_base_q[31:0] <= {pwdata_i[31:12], 12'b0};
      end
      if (apb_write && apb_word == RegDrainBaseHi) begin
        drain_base_q[63:32] <= pwdata_i;
      end
      if (since_reset_q != '1) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
      if (epoch_tick_i && !tick_q) begin
        since_tick_q <= '0;
      end else if (since_tick_q != '1) begin
        since_tick_q <= since_tick_q + 1'b1;
      end
      if (swap_write || (epoch_tick_i && !tick_q && ctrl_q[CtrlTickEn])) begin
        manual_request_q <= 1'b1;
      end else if (drain_start) begin
        manual_request_q <= 1'b0;
      end
    end
  end

  // Count bursts in flight and bursts whose data is complete
  tally_t aw_total_q;
  tally_t w_total_q;
  tally_t outstanding_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_total_q    <= '0;
      w_total_q     <= '0;
      outstanding_q <= '0;
    end else begin
      aw_total_q    <= aw_total_q + tally_t'(aw_done);
      w_total_q     <= w_total_q + tally_t'(w_last_done);
      outstanding_q <= outstanding_q + tally_t'(aw_done) - tally_t'(b_done);
    end
  end

  // Track a full-rate stream around a requested swap
  logic stall_q;
  logic accept_q;
  logic accept_before_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stall_q         <= 1'b0;
      accept_q        <= 1'b0;
      accept_before_q <= 1'b0;
    end else begin
      stall_q         <= lane_stall;
      accept_q        <= |lane_accept;
      accept_before_q <= accept_q;
    end
  end

  // Find a saturated counter in a drained beat
  logic saturated_beat;

  always_comb begin
    saturated_beat = 1'b0;
    for (int word = 0; word < CountersPerBeat; word++) begin
      if (m_axi_wvalid_o && m_axi_wready_i &&
          m_axi_wdata_o[word*CounterWidth+:CounterWidth] == CounterMax) begin
        saturated_beat = 1'b1;
      end
    end
  end

  // Count reports that carry one epoch number
  logic   [EpochWidth-1:0] report_epoch_q;
  tally_t                  epoch_reports_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_epoch_q  <= '0;
      epoch_reports_q <= '0;
    end else if (report_done) begin
      report_epoch_q <= m_axis_tdata_o[EpochLsb+:EpochWidth];
      if (m_axis_tdata_o[EpochLsb+:EpochWidth] != report_epoch_q) begin
        epoch_reports_q <= tally_t'(1);
      end else if (epoch_reports_q != '1) begin
        epoch_reports_q <= epoch_reports_q + 1'b1;
      end
    end
  end

  // Update streams
  if (NumLanes > 1) begin : g_lanes
    LanesEqualKeys_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        &lane_accept && s_axis_tdata_i[0] == s_axis_tdata_i[1]);
    LanesDistinctKeys_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        &lane_accept && s_axis_tdata_i[0] != s_axis_tdata_i[1]);
    LaneOneAlone_C :
    cover property (@(posedge clk_i) disable iff (!rst_ni) lane_accept[1] && !s_axis_tvalid_i[0]);
  end

  InputStall_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lane_stall);
  InputStallEnabled_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      lane_stall && ctrl_q[CtrlEnable] && since_reset_q >= ClearDoneCycles);
  ByteWeightZero_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) byte_mode_q && byte_weight_zero);
  ByteWeightMax_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) byte_mode_q && byte_weight_max);
  SwapUnderTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      manual_request_q && accept_before_q && stall_q && |lane_accept);

  // Reports
  ReportBackpressure_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axis_tvalid_o && !m_axis_tready_i);
  ReportBackpressureStall_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_tvalid_o && !m_axis_tready_i && lane_stall && ctrl_q[CtrlEnable] &&
      since_reset_q >= ClearDoneCycles);
  ReportLaterEpoch_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      report_done && m_axis_tdata_o[EpochLsb+:EpochWidth] != '0);
  ReportsBeyondFilter_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_reports_q > FilterLimit);

  // Drain
  DrainStart_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drain_start);
  DrainHighBase_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      drain_start && m_axi_awaddr_o[63:32] != '0);
  AddressBackpressure_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o && !m_axi_awready_i);
  DataBackpressure_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o && !m_axi_wready_i);
  AddressAheadOfData_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_done && aw_total_q != w_total_q);
  DataAheadOfAddress_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && m_axi_wready_i && !aw_done && w_total_q == aw_total_q);
  BurstsOutstandingMax_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q == tally_t'(DrainOutstanding));
  DrainSaturatedCounter_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) saturated_beat);
  SlaveError_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_done && m_axi_bresp_i == 2'b10);

  // Swap requests
  SwapCommand_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_write);
  SwapWhileDraining_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) swap_write && outstanding_q != '0);
  TickRequest_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_tick_i && !tick_q && ctrl_q[CtrlTickEn]);
  TimerDrain_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      drain_start && ctrl_q[CtrlTimerEn] && !manual_request_q);
  RequestsTogether_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      swap_write && since_tick_q <= RequestWindow && (&ctrl_q));
  ApplyCommand_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write);

  // Registers
  StatusClearing_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read && prdata_o[StatusClearing]);
  StatusBusyDraining_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && prdata_o[StatusSwapBusy] && prdata_o[StatusDraining]);
  StatusHeld_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read && prdata_o[StatusHeld]);
  StatusApplyPending_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && prdata_o[StatusApplyPending]);
  StatusImageBad_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read && prdata_o[StatusImageBad]);
  StatusIdle_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) status_read && prdata_o[StatusIdle]);
  FilterEvictSeen_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      int_status_read && prdata_o[IntFilterEvict]);
  SwapHeldSeen_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) int_status_read && prdata_o[IntSwapHeld]);
  HeldSwapsCounted_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_word == RegHeldSwaps && prdata_o != '0);
  EvictionsCounted_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_word == RegFilterEvictions && prdata_o != '0);
  DrainErrorsCounted_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_word == RegDrainErrors && prdata_o != '0);
  CounterClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counter_write);
  CounterClearWhileCounting_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      counter_write && apb_word == RegUpdates && |lane_accept);
  CounterReadNonZero_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) counter_read && prdata_o != '0);
  IntStatusClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_word == RegIntStatus && pwdata_i != '0);
  PeriodBelowRange_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_word == RegPeriod && pwdata_i < PeriodMin);
  PeriodAboveRange_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_word == RegPeriod && pwdata_i > PeriodMax);
  KeyMaskPartial_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_word >= RegKeyMask0 && apb_word <= RegKeyMask3 && pwdata_i != '1);
  ReadOnlyWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_only_write);
  CommandRead_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && apb_word == RegCmd);
  UnalignedAddress_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_done && paddr_i[1:0] != '0);
  UnmappedRead_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && pslverr_o);
  UnmappedWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && pslverr_o);
  InterruptRaised_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);

  // Reset. These points must see the cycle in which reset falls, so they
  // are not disabled by it.
  ResetDuringDrain_C :
  cover property (@(posedge clk_i) started_q && !rst_ni && rst_q && outstanding_q != '0);
  ResetDuringTraffic_C :
  cover property (@(posedge clk_i) started_q && !rst_ni && rst_q && stream_busy_q);
  ApbFirstCycle_C :
  cover property (@(posedge clk_i) started_q && rst_ni && !rst_q && psel_i);

endmodule

// RAM wrapper cover points

module tcms_cover_ram #(
    parameter  int unsigned Depth     = 512,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 re_i,
    input logic [AddrWidth-1:0] raddr_i,
    input logic                 we_i,
    input logic [AddrWidth-1:0] waddr_i,
    input logic                 clr_i
);

  // Remember the last write
  logic                 written_q;
  logic [AddrWidth-1:0] written_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q      <= 1'b0;
      written_addr_q <= '0;
    end else begin
      written_q      <= we_i;
      written_addr_q <= waddr_i;
    end
  end

  RamReadAfterWrite_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      re_i && written_q && raddr_i == written_addr_q);
  RamClear_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clr_i);

endmodule

// Bind through ports only
bind tcms_top tcms_cover_points u_cover_points (.*);
bind tcms_ram_1r1w tcms_cover_ram #(.Depth(Depth)) u_cover_ram (.*);

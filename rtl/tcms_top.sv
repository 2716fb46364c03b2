// Titania-CMS top level

`include "tcms_assert.svh"

module tcms_top
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    localparam int unsigned StreamKeyWidth = 128,
    localparam int unsigned AxiLenWidth    = 8,
    localparam int unsigned AxiSizeWidth   = 3,
    localparam int unsigned AxiBurstWidth  = 2,
    localparam int unsigned AxiCacheWidth  = 4,
    localparam int unsigned AxiProtWidth   = 3,
    localparam int unsigned AxiRespWidth   = 2,
    localparam int unsigned AxiStrbWidth   = AxiDataWidth / 8,
    localparam int unsigned RegWidth       = 32,
    localparam int unsigned ApbStrbWidth   = RegWidth / 8,
    localparam int unsigned ApbProtWidth   = 3
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         test_en_i,
    // Update streams
    input  logic [     NumLanes-1:0]                     s_axis_tvalid_i,
    output logic [     NumLanes-1:0]                     s_axis_tready_o,
    // The formal build hashes only the low KeyWidth bits of each key
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [     NumLanes-1:0][StreamKeyWidth-1:0] s_axis_tdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [     NumLanes-1:0][   WeightWidth-1:0] s_axis_tuser_i,
    // Reports
    output logic                                         m_axis_tvalid_o,
    input  logic                                         m_axis_tready_i,
    output logic [  ReportWidth-1:0]                     m_axis_tdata_o,
    // Drain write address
    output logic [   AxiIdWidth-1:0]                     m_axi_awid_o,
    output logic [ AxiAddrWidth-1:0]                     m_axi_awaddr_o,
    output logic [  AxiLenWidth-1:0]                     m_axi_awlen_o,
    output logic [ AxiSizeWidth-1:0]                     m_axi_awsize_o,
    output logic [AxiBurstWidth-1:0]                     m_axi_awburst_o,
    output logic [AxiCacheWidth-1:0]                     m_axi_awcache_o,
    output logic [ AxiProtWidth-1:0]                     m_axi_awprot_o,
    output logic                                         m_axi_awvalid_o,
    input  logic                                         m_axi_awready_i,
    // Drain write data
    output logic [ AxiDataWidth-1:0]                     m_axi_wdata_o,
    output logic [ AxiStrbWidth-1:0]                     m_axi_wstrb_o,
    output logic                                         m_axi_wlast_o,
    output logic                                         m_axi_wvalid_o,
    input  logic                                         m_axi_wready_i,
    // Drain write response
    input  logic [   AxiIdWidth-1:0]                     m_axi_bid_i,
    input  logic [ AxiRespWidth-1:0]                     m_axi_bresp_i,
    input  logic                                         m_axi_bvalid_i,
    output logic                                         m_axi_bready_o,
    // Registers
    input  logic [ ApbAddrWidth-1:0]                     paddr_i,
    input  logic                                         psel_i,
    input  logic                                         penable_i,
    input  logic                                         pwrite_i,
    input  logic [     RegWidth-1:0]                     pwdata_i,
    input  logic [ ApbStrbWidth-1:0]                     pstrb_i,
    input  logic [ ApbProtWidth-1:0]                     pprot_i,
    output logic [     RegWidth-1:0]                     prdata_o,
    output logic                                         pready_o,
    output logic                                         pslverr_o,
    // Epoch tick and interrupt
    input  logic                                         epoch_tick_i,
    output logic                                         irq_o
);

  localparam int unsigned IqCountWidth = $clog2(IssueQueueDepth + 1);
  localparam int unsigned EventWidth = SlotWidth + 1;

  // Configuration and control
  logic                                                  enable;
  logic                                                  timer_en;
  logic                                                  tick_en;
  logic         [       RegWidth-1:0]                    period;
  logic                                                  swap_cmd;
  logic         [   AxiAddrWidth-1:0]                    drain_base;
  epoch_cfg_t                                            epoch_cfg;
  logic                                                  cfg_load;

  // Intake
  key_t         [       NumLanes-1:0]                    lane_key;
  intake_beat_t                                          intake_beat;
  key_t                                                  key_head         [2];
  logic         [                1:0]                    key_valid;
  logic         [                1:0]                    key_pop;
  logic         [     EventWidth-1:0]                    accepted;
  logic                                                  stall;
  logic                                                  intake_busy;

  // Hash and core
  hash_beat_t                                            hash_beat;
  logic         [   IqCountWidth-1:0]                    iq_free;
  result_t                                               result;
  logic         [     EventWidth-1:0]                    credit_return;
  logic                                                  active_copy;
  logic                                                  flush_done;
  logic                                                  clearing;
  logic         [     EventWidth-1:0]                    folds;
  logic                                                  core_idle;

  // Drain port
  drain_rd_t                                             drain_rd;
  counter_t     [CountersPerBeat-1:0][              1:0] drain_rdata;
  drain_wr_t                                             drain_wr;
  logic         [        NumRows-1:0][RegionsPerRow-1:0] touched;
  logic                                                  touch_clr;
  row_t                                                  touch_clr_row;
  region_t                                               touch_clr_region;

  // Epochs and drain
  logic                                                  marker_req;
  logic                                                  marker_take;
  logic                                                  marker_seen;
  logic                                                  drain_start;
  logic                                                  drain_done;
  logic                                                  drain_busy;
  epoch_t                                                epoch;
  logic                                                  swap_busy;
  logic                                                  held;
  logic                                                  held_event;
  logic                                                  swap_event;
  logic                                                  draining;
  logic                                                  err_event;
  logic         [   AxiAddrWidth-1:0]                    err_addr;
  logic                                                  image_bad;

  // Reporter
  logic         [     EventWidth-1:0]                    report_event;
  logic         [     EventWidth-1:0]                    evict_event;
  logic                                                  reporter_busy;

  logic                                                  idle;

  // Take each lane's key at the build's key width
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_key
    assign lane_key[lane] = s_axis_tdata_i[lane][KeyWidth-1:0];
  end

  tcms_intake u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (lane_key),
      .s_axis_tuser_i (s_axis_tuser_i),
      .enable_i       (enable),
      .clearing_i     (clearing),
      .epoch_cfg_i    (epoch_cfg),
      .marker_req_i   (marker_req),
      .marker_take_o  (marker_take),
      .iq_free_i      (iq_free),
      .beat_o         (intake_beat),
      .key_head_o     (key_head),
      .key_valid_o    (key_valid),
      .key_pop_i      (key_pop),
      .accepted_o     (accepted),
      .stall_o        (stall),
      .busy_o         (intake_busy)
  );

  tcms_hash u_hash (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .beat_i     (intake_beat),
      .epoch_cfg_i(epoch_cfg),
      .cfg_load_i (cfg_load),
      .beat_o     (hash_beat)
  );

  tcms_core u_core (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .beat_i            (hash_beat),
      .iq_free_o         (iq_free),
      .result_o          (result),
      .credit_return_i   (credit_return),
      .active_copy_o     (active_copy),
      .flush_done_o      (flush_done),
      .drain_rd_i        (drain_rd),
      .drain_rdata_o     (drain_rdata),
      .drain_wr_i        (drain_wr),
      .touched_o         (touched),
      .touch_clr_i       (touch_clr),
      .touch_clr_row_i   (touch_clr_row),
      .touch_clr_region_i(touch_clr_region),
      .clearing_o        (clearing),
      .folds_o           (folds),
      .idle_o            (core_idle)
  );

  tcms_epoch u_epoch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable),
      .timer_en_i   (timer_en),
      .tick_en_i    (tick_en),
      .period_i     (period),
      .swap_cmd_i   (swap_cmd),
      .epoch_tick_i (epoch_tick_i),
      .clearing_i   (clearing),
      .marker_req_o (marker_req),
      .marker_take_i(marker_take),
      .flush_done_i (flush_done),
      .drain_start_o(drain_start),
      .drain_done_i (drain_done),
      .marker_seen_i(marker_seen),
      .epoch_o      (epoch),
      .swap_busy_o  (swap_busy),
      .held_o       (held),
      .held_event_o (held_event),
      .swap_event_o (swap_event),
      .draining_o   (draining)
  );

  tcms_drain u_drain (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .drain_start_i     (drain_start),
      .base_i            (drain_base),
      .drain_rd_o        (drain_rd),
      .drain_rdata_i     (drain_rdata),
      .drain_wr_o        (drain_wr),
      .touched_i         (touched),
      .touch_clr_o       (touch_clr),
      .touch_clr_row_o   (touch_clr_row),
      .touch_clr_region_o(touch_clr_region),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_awcache_o   (m_axi_awcache_o),
      .m_axi_awprot_o    (m_axi_awprot_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .drain_done_o      (drain_done),
      .busy_o            (drain_busy),
      .err_event_o       (err_event),
      .err_addr_o        (err_addr),
      .image_bad_o       (image_bad)
  );

  tcms_reporter u_reporter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .test_en_i      (test_en_i),
      .result_i       (result),
      .key_head_i     (key_head),
      .key_valid_i    (key_valid),
      .key_pop_o      (key_pop),
      .epoch_cfg_i    (epoch_cfg),
      .cfg_load_i     (cfg_load),
      .epoch_i        (epoch),
      .credit_return_o(credit_return),
      .marker_seen_o  (marker_seen),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .report_event_o (report_event),
      .evict_event_o  (evict_event),
      .busy_o         (reporter_busy)
  );

  // Count the drain too, although it only runs inside a swap
  assign idle = !intake_busy && core_idle && !reporter_busy && !swap_busy && !drain_busy;

  tcms_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .enable_o      (enable),
      .timer_en_o    (timer_en),
      .tick_en_o     (tick_en),
      .period_o      (period),
      .swap_cmd_o    (swap_cmd),
      .base_o        (drain_base),
      .epoch_cfg_o   (epoch_cfg),
      .cfg_load_o    (cfg_load),
      .marker_take_i (marker_take),
      .clearing_i    (clearing),
      .swap_busy_i   (swap_busy),
      .draining_i    (draining),
      .held_i        (held),
      .image_bad_i   (image_bad),
      .idle_i        (idle),
      .active_copy_i (active_copy),
      .epoch_i       (epoch),
      .drain_done_i  (drain_done),
      .err_event_i   (err_event),
      .err_addr_i    (err_addr),
      .accepted_i    (accepted),
      .stall_i       (stall),
      .folds_i       (folds),
      .held_event_i  (held_event),
      .report_event_i(report_event),
      .evict_event_i (evict_event),
      .swap_event_i  (swap_event),
      .irq_o         (irq_o)
  );

  // Top-level checks
  `TCMS_ASSERT(ReadyShared_A, s_axis_tready_o == '0 || s_axis_tready_o == '1)
  `TCMS_ASSERT(NoAcceptWhileClearing_A, clearing |-> s_axis_tready_o == '0)

endmodule

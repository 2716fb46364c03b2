// LPM lookup top level

`include "tcms_assert.svh"

module tcms_lpm_top
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
#(
    localparam int unsigned ApbStrbWidth = RegWidth / 8,
    localparam int unsigned ApbProtWidth = 3
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    test_en_i,
    // Lookups
    input  logic                    lkp_valid_i,
    output logic                    lkp_ready_o,
    input  logic [    KeyWidth-1:0] lkp_key_i,
    // Responses
    output logic                    rsp_valid_o,
    output logic                    rsp_hit_o,
    output logic                    rsp_default_o,
    output logic [ LengthWidth-1:0] rsp_length_o,
    output logic [NextHopWidth-1:0] rsp_next_hop_o,
    // Registers
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [    RegWidth-1:0] pwdata_i,
    // Every write writes all 32 bits and every access is allowed, so the
    // strobes and the protection are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [ApbProtWidth-1:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [    RegWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o
);

  // Stage numbers of the op records I, H, N, C and P. N feeds only C.
  localparam int unsigned StageI = 0;
  localparam int unsigned StageH = 1;
  localparam int unsigned StageC = 3;
  localparam int unsigned StageP = 4;
  localparam int unsigned Stages = StageP + 1;

  typedef struct packed {
    key_t    key;
    length_t length;
    row_t    row;
  } op_payload_t;

  // Slot choice and ready
  logic                           ready_q;
  logic                           accept;
  op_kind_e                       entry_kind;
  op_payload_t                    entry_payload;
  op_t             [  Stages-1:0] stage_op;

  // Engine
  logic                           engine_ready;
  logic                           engine_busy;
  result_t                        engine_result;
  logic                           engine_done;
  logic                           engine_full;
  logic                           engine_not_found;
  logic                           engine_bubble;
  logic                           engine_op_valid;
  op_t                            engine_op;
  logic                           engine_hold;
  write_desc_t                    engine_write;
  logic            [  Levels-1:0] level_active;
  node_count_t     [  Levels-1:0] node_counts;
  segment_count_t  [Segments-1:0] segment_counts;
  route_count_t                   route_count;
  logic                           default_set;

  // Registers
  cmd_t                           cmd;
  level_range_t    [  Levels-1:0] ranges;

  // Tables
  level_hash_t     [  Levels-1:0] hash_h;
  level_match_t    [  Levels-1:0] direct_match;
  default_route_t                 default_route;
  bitmap_t                        direct_probe;
  segment_result_t [Segments-1:0] segment_results;
  node_probe_t     [Segments-1:0] segment_probes;
  node_probe_t                    node_probe;
  route_req_t                     route_req;
  route_result_t                  route_result;

  // Raise ready unless the engine holds it for a bubble or a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !engine_hold;
    end
  end

  assign accept = lkp_valid_i && ready_q;

  // Give the slot to the port's lookup, else to the engine's op
  always_comb begin
    entry_kind = OP_NONE;
    entry_payload = '{key: engine_op.key, length: engine_op.length, row: engine_op.row};
    if (accept) begin
      entry_kind = OP_LOOKUP;
      entry_payload = '{key: lkp_key_i, length: '0, row: '0};
    end else if (engine_op_valid) begin
      entry_kind = engine_op.kind;
    end
  end

  // Op records, each loaded only when a valid op moves in
  for (genvar s = 0; s < Stages; s++) begin : g_stage
    op_kind_e    kind_d;
    op_kind_e    kind_q;
    op_payload_t payload_d;
    op_payload_t payload_q;
    logic        load;
    logic        stage_clk;

    if (s == StageI) begin : g_entry
      assign kind_d    = entry_kind;
      assign payload_d = entry_payload;
    end else begin : g_follow
      assign kind_d = stage_op[s-1].kind;
      assign payload_d = '{
              key: stage_op[s-1].key,
              length: stage_op[s-1].length,
              row: stage_op[s-1].row
          };
    end

    assign load = kind_d != OP_NONE;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        kind_q <= OP_NONE;
      end else begin
        kind_q <= kind_d;
      end
    end

    tcms_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (load),
        .test_en_i(test_en_i),
        .clk_o    (stage_clk)
    );

    tcms_pipe_reg #(
        .T(op_payload_t)
    ) u_payload (
        .clk_i(stage_clk),
        .en_i (load),
        .d_i  (payload_d),
        .q_o  (payload_q)
    );

    assign stage_op[s] = '{
            kind: kind_q,
            key: payload_q.key,
            length: payload_q.length,
            row: payload_q.row
        };
  end

  // Stems, buckets and segments
  tcms_lpm_hash u_hash (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .op_i     (stage_op[StageI]),
      .ranges_i (ranges),
      .hash_o   (hash_h)
  );

  // Direct levels and default route
  tcms_lpm_direct u_direct (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .op_h_i        (stage_op[StageH]),
      .level_active_i(level_active),
      .write_i       (engine_write),
      .op_c_i        (stage_op[StageC]),
      .match_o       (direct_match),
      .default_o     (default_route),
      .probe_bitmap_o(direct_probe)
  );

  // Node segments
  for (genvar s = 0; s < Segments; s++) begin : g_segment
    tcms_lpm_segment #(
        .Index(s)
    ) u_segment (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .test_en_i     (test_en_i),
        .ranges_i      (ranges),
        .level_active_i(level_active),
        .op_h_i        (stage_op[StageH]),
        .hash_h_i      (hash_h),
        .write_i       (engine_write),
        .op_c_i        (stage_op[StageC]),
        .result_o      (segment_results[s]),
        .probe_o       (segment_probes[s])
    );
  end

  // Merge the probes, which are zero from every segment that did not read
  always_comb begin
    node_probe = '0;
    for (int s = 0; s < Segments; s++) begin
      node_probe = node_probe | segment_probes[s];
    end
  end

  // Deepest match and route hash
  tcms_lpm_match u_match (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .test_en_i (test_en_i),
      .op_p_i    (stage_op[StageP]),
      .direct_i  (direct_match),
      .segments_i(segment_results),
      .default_i (default_route),
      .req_o     (route_req)
  );

  // Route table
  tcms_lpm_route u_route (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .test_en_i(test_en_i),
      .req_i    (route_req),
      .write_i  (engine_write),
      .result_o (route_result)
  );

  // Command engine
  tcms_lpm_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .cmd_i           (cmd),
      .ranges_i        (ranges),
      .ready_o         (engine_ready),
      .busy_o          (engine_busy),
      .result_o        (engine_result),
      .done_o          (engine_done),
      .full_o          (engine_full),
      .not_found_o     (engine_not_found),
      .bubble_o        (engine_bubble),
      .accept_i        (accept),
      .op_valid_o      (engine_op_valid),
      .op_o            (engine_op),
      .hold_o          (engine_hold),
      .write_o         (engine_write),
      .op_h_i          (stage_op[StageH]),
      .hash_h_i        (hash_h),
      .op_p_i          (stage_op[StageP]),
      .node_probe_i    (node_probe),
      .direct_probe_i  (direct_probe),
      .route_result_i  (route_result),
      .level_active_o  (level_active),
      .node_counts_o   (node_counts),
      .segment_counts_o(segment_counts),
      .route_count_o   (route_count),
      .default_set_o   (default_set)
  );

  // Registers
  tcms_lpm_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .paddr_i         (paddr_i),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .pwdata_i        (pwdata_i),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .irq_o           (irq_o),
      .cmd_o           (cmd),
      .ranges_o        (ranges),
      .ready_i         (engine_ready),
      .busy_i          (engine_busy),
      .result_i        (engine_result),
      .done_i          (engine_done),
      .full_i          (engine_full),
      .not_found_i     (engine_not_found),
      .bubble_i        (engine_bubble),
      .node_counts_i   (node_counts),
      .segment_counts_i(segment_counts),
      .route_count_i   (route_count),
      .default_set_i   (default_set),
      .route_result_i  (route_result)
  );

  // Drive the ports
  assign lkp_ready_o    = ready_q;
  assign rsp_valid_o    = route_result.kind == OP_LOOKUP;
  assign rsp_hit_o      = rsp_valid_o && route_result.hit;
  assign rsp_default_o  = rsp_valid_o && route_result.is_default;
  assign rsp_length_o   = rsp_valid_o ? route_result.length : '0;
  assign rsp_next_hop_o = rsp_valid_o ? route_result.next_hop : '0;

  // Port checks
  `TCMS_ASSERT_KNOWN(ReadyKnown_A, lkp_ready_o)
  `TCMS_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `TCMS_ASSERT_KNOWN(ValidKnown_A, lkp_valid_i)
  `TCMS_ASSERT(AcceptedKeyKnown_A, accept |-> !$isunknown(lkp_key_i))
  `TCMS_ASSERT(RspKnown_A, rsp_valid_o |-> !$isunknown({rsp_hit_o, rsp_default_o, rsp_length_o,
                                                        rsp_next_hop_o}))
  `TCMS_ASSERT(ResponseAtLatency_A, accept |-> ##Latency rsp_valid_o)
  `TCMS_ASSERT(NoResponseWithoutLookup_A, rsp_valid_o |-> $past(accept, Latency))
  `TCMS_ASSERT(
      MissIsEmpty_A,
      rsp_valid_o && !rsp_hit_o |-> !rsp_default_o && rsp_length_o == '0 && rsp_next_hop_o == '0)
  `TCMS_ASSERT(DefaultHasNoLength_A, rsp_valid_o && rsp_default_o |-> rsp_length_o == '0)

  // Ready and slot choice
  `TCMS_ASSERT(ReadyLowAfterHold_A, engine_hold |=> !lkp_ready_o)
  `TCMS_ASSERT(ReadyFromHold_A, lkp_ready_o == !$past(engine_hold) || !$past(rst_ni))
  `TCMS_ASSERT(ClearRowInReadyLow_A, engine_op_valid && engine_op.kind == OP_CLEAR |-> !lkp_ready_o)
  `TCMS_ASSERT(
      EngineOpKind_A,
      engine_op_valid |-> engine_op.kind inside {OP_CMD_LOOKUP, OP_PROBE, OP_WRITE, OP_CLEAR})
  `TCMS_ASSERT(BubbleCarriesOp_A, engine_hold |=> engine_op_valid)
  `TCMS_ASSERT_KNOWN(EngineOpValidKnown_A, engine_op_valid)
  `TCMS_ASSERT_KNOWN(EngineHoldKnown_A, engine_hold)
  `TCMS_ASSERT(EngineOpKnown_A, engine_op_valid |-> !$isunknown(engine_op))

  `TCMS_COVER(BackToBack_C, accept ##1 accept)
  `TCMS_COVER(EngineOpInGap_C, engine_op_valid && !accept && lkp_ready_o)
  `TCMS_COVER(Bubble_C, engine_hold && !(engine_op_valid && engine_op.kind == OP_CLEAR))

endmodule

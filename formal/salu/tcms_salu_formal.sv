// Formal harness of the stateful stage

module tcms_salu_formal
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    parameter  bit          CheckOrder       = 1'b1,
    // Compare the tile words with the model's array
    parameter  bit          CheckArray       = 1'b1,
    // Compare CPU read data and busy with the model's
    parameter  bit          CheckCpu         = 1'b1,
    // Compare the refusal of every CMD write with the model's
    parameter  bit          CheckRefusal     = 1'b1,
    // Compare the responses with the model's
    parameter  bit          CheckResponse    = 1'b1,
    // Operands, constants and CPU write data are sign-extended from this many free bits
    parameter  int unsigned OperandBits      = 3,
    // Check the ALU inputs of every request in X and the register state, and assume both up to
    // two steps back
    parameter  bit          CheckAluInputs   = 1'b1,
    parameter  bit          CheckState       = 1'b1,
    parameter  bit          AssumeLemmas     = 1'b1,
    // Assume that the stage's and the model's datapath instances agree on equal inputs
    parameter  bit          AssumeConsistent = 1'b1,
    // Prove that the ALUs keep results within the operation width, on a free instance
    parameter  bit          CheckAluFit      = 1'b0,
    // Assume that fact of the stage's own ALUs
    parameter  bit          AssumeAluFit     = 1'b1,
    // Requests offered in the whole run
    parameter  int unsigned RequestLimit     = 32'hFFFF_FFFF,
    localparam int unsigned ApbAddrWidth     = 12,
    localparam int unsigned RegWidth         = 32
) (
    input logic                  clk_i,
    // Free requests
    input logic                  req_valid_i,
    input logic [IndexWidth-1:0] req_index_i,
    input logic [ ProgWidth-1:0] req_prog_i,
    input logic [ HalfWidth-1:0] req_a_i,
    input logic [ HalfWidth-1:0] req_b_i,
    // Free choices of the register sequencer
    input logic                  apb_start_i,
    input logic [           3:0] apb_reg_i,
    input logic                  apb_write_i,
    input logic [  RegWidth-1:0] apb_data_i
);

  localparam int unsigned History = Latency - 1;

  typedef logic [ApbAddrWidth-1:0] apb_addr_t;
  typedef logic [RegWidth-1:0] reg_t;

  // Sequencer register choices
  typedef enum logic [3:0] {
    PickRegion    = 4'd0,
    PickCond      = 4'd1,
    PickAluLo1    = 4'd2,
    PickAluLo2    = 4'd3,
    PickAluHi1    = 4'd4,
    PickAluHi2    = 4'd5,
    PickOut       = 4'd6,
    PickK0        = 4'd7,
    PickK1        = 4'd8,
    PickCmd       = 4'd9,
    PickCpuAddr   = 4'd10,
    PickFillCount = 4'd11,
    PickWdataLo   = 4'd12,
    PickWdataHi   = 4'd13,
    PickCpuWait   = 4'd14,
    PickRdata     = 4'd15
  } pick_e;

  // Sign-extend a narrow free value, so that both ends of every width are reachable
  function automatic half_t widen(logic [HalfWidth-1:0] value);
    half_t narrow;
    narrow = value & ((half_t'(1) << OperandBits) - 1);
    return value[OperandBits-1] ? narrow | ~((half_t'(1) << OperandBits) - 1) : narrow;
  endfunction

  // Stage ports
  logic                      rst_n;
  logic                      req_valid;
  logic                      req_ready;
  half_t                     req_a;
  half_t                     req_b;
  logic                      rsp_valid;
  half_t                     rsp_result;
  pred_t                     rsp_pred;
  logic                      rsp_error;
  apb_addr_t                 paddr;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  reg_t                      pwdata;
  reg_t                      prdata;
  logic                      pready;
  logic                      pslverr;
  logic                      irq;
  logic                      accept;
  logic       [        31:0] requests_q;

  // Sequencer
  logic                      access_q;
  apb_addr_t                 setup_addr;
  logic                      setup_write;
  reg_t                      setup_data;
  apb_addr_t                 addr_q;
  logic                      write_q;
  reg_t                      data_q;

  // Model outputs
  logic                      exp_valid;
  half_t                     exp_result;
  pred_t                     exp_pred;
  logic                      exp_error;
  word_t                     exp_rdata;
  logic                      exp_busy;
  logic                      cmd_write;
  logic                      cmd_refused;
  logic                      op_valid;
  op_kind_e                  op_kind;
  word_addr_t                op_word;
  logic                      op_changes;
  logic                      apply_moves;
  word_t      [   Words-1:0] exp_array;
  prog_t                     exp_stage;
  prog_t      [Programs-1:0] exp_table;
  logic       [        15:0] exp_cpu_addr;
  logic       [        15:0] exp_fill_count;
  word_t                     exp_wdata;
  action_t                   exp_action;
  half_t                     exp_old_lo;
  half_t                     exp_old_hi;
  half_t                     exp_alu_lo;
  half_t                     exp_alu_hi;
  pred_t                     exp_pred_now;
  half_t                     exp_new_lo;
  half_t                     exp_new_hi;
  half_t                     exp_result_now;

  // Hold reset in the first cycle only. Every register without a reset starts unconstrained.
  logic                      started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // Narrow the request operands
  assign req_valid = rst_n && req_valid_i && requests_q < RequestLimit;

  // Count the accepted requests against RequestLimit
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      requests_q <= '0;
    end else if (accept) begin
      requests_q <= requests_q + 32'd1;
    end
  end

  assign req_a = widen(req_a_i);
  assign req_b = widen(req_b_i);

  // Shape the transfer picked in a setup cycle
  always_comb begin
    setup_write = apb_write_i;
    setup_data  = '0;
    setup_addr  = '0;
    unique case (pick_e'(apb_reg_i))
      PickRegion: begin
        setup_addr = 12'h080;
        setup_data = apb_data_i & 32'h0000_1FFF;
      end
      PickCond: begin
        setup_addr = 12'h084;
        setup_data = apb_data_i & 32'h03FF_03FF;
      end
      PickAluLo1: begin
        setup_addr = 12'h088;
        setup_data = apb_data_i & 32'h0000_3FFF;
      end
      PickAluLo2: begin
        setup_addr = 12'h08C;
        setup_data = apb_data_i & 32'h0000_3FFF;
      end
      PickAluHi1: begin
        setup_addr = 12'h090;
        setup_data = apb_data_i & 32'h0000_3FFF;
      end
      PickAluHi2: begin
        setup_addr = 12'h094;
        setup_data = apb_data_i & 32'h0000_3FFF;
      end
      PickOut: begin
        setup_addr = 12'h098;
        setup_data = apb_data_i & 32'h0000_007F;
      end
      PickK0: begin
        setup_addr = 12'h09C;
        setup_data = widen(apb_data_i);
      end
      PickK1: begin
        setup_addr = 12'h0A0;
        setup_data = widen(apb_data_i);
      end
      PickCmd: begin
        setup_addr = 12'h00C;
        setup_data = apb_data_i & 32'h0000_0077;
      end
      PickCpuAddr: begin
        setup_addr = 12'h01C;
        setup_data = apb_data_i & 32'h0000_000F;
      end
      PickFillCount: begin
        setup_addr = 12'h020;
        setup_data = apb_data_i & 32'h0000_000F;
      end
      PickWdataLo: begin
        setup_addr = 12'h024;
        setup_data = widen(apb_data_i);
      end
      PickWdataHi: begin
        setup_addr = 12'h028;
        setup_data = widen(apb_data_i);
      end
      PickCpuWait: begin
        setup_addr = 12'h018;
        setup_data = apb_data_i & 32'h0000_0003;
      end
      default: begin
        setup_addr  = apb_data_i[0] ? 12'h030 : 12'h02C;
        setup_write = 1'b0;
      end
    endcase
  end

  // Drive legal APB transfers: a setup cycle, then access cycles until ready
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      addr_q   <= '0;
      write_q  <= 1'b0;
      data_q   <= '0;
    end else if (access_q) begin
      access_q <= !pready;
    end else if (apb_start_i) begin
      access_q <= 1'b1;
      addr_q   <= setup_addr;
      write_q  <= setup_write;
      data_q   <= setup_data;
    end
  end

  assign psel    = rst_n && (access_q || apb_start_i);
  assign penable = access_q;
  assign paddr   = access_q ? addr_q : setup_addr;
  assign pwrite  = access_q ? write_q : setup_write;
  assign pwdata  = access_q ? data_q : setup_data;

  tcms_salu_top u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .test_en_i   (1'b0),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_index_i (req_index_i),
      .req_prog_i  (req_prog_i),
      .req_a_i     (req_a),
      .req_b_i     (req_b),
      .rsp_valid_o (rsp_valid),
      .rsp_result_o(rsp_result),
      .rsp_pred_o  (rsp_pred),
      .rsp_error_o (rsp_error),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (4'hF),
      .pprot_i     (3'b000),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );

  assign accept = req_valid && req_ready;

  // Sequential model
  tcms_salu_ref u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .accept_i     (accept),
      .req_index_i  (req_index_i),
      .req_prog_i   (req_prog_i),
      .req_a_i      (req_a),
      .req_b_i      (req_b),
      .paddr_i      (paddr),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .pwdata_i     (pwdata),
      .pready_i     (pready),
      .ready_i      (u_dut.array_ready),
      .rsp_valid_o  (exp_valid),
      .rsp_result_o (exp_result),
      .rsp_pred_o   (exp_pred),
      .rsp_error_o  (exp_error),
      .rdata_o      (exp_rdata),
      .busy_o       (exp_busy),
      .cmd_write_o  (cmd_write),
      .cmd_refused_o(cmd_refused),
      .op_valid_o   (op_valid),
      .op_kind_o    (op_kind),
      .op_word_o    (op_word),
      .op_changes_o (op_changes),
      .apply_moves_o(apply_moves),
      .stage_o      (exp_stage),
      .table_o      (exp_table),
      .cpu_addr_o   (exp_cpu_addr),
      .fill_count_o (exp_fill_count),
      .wdata_o      (exp_wdata),
      .action_o     (exp_action),
      .old_lo_o     (exp_old_lo),
      .old_hi_o     (exp_old_hi),
      .alu_lo_o     (exp_alu_lo),
      .alu_hi_o     (exp_alu_hi),
      .pred_o       (exp_pred_now),
      .new_lo_o     (exp_new_lo),
      .new_hi_o     (exp_new_hi),
      .result_o     (exp_result_now),
      .array_o      (exp_array)
  );

  // Remember the sources of the last cycles, newest first
  logic       [History-1:0] hist_source_q;
  word_addr_t               hist_word_q   [History];
  logic                     op_source;
  logic       [  Words-1:0] quiet;

  assign op_source = op_valid && is_source(op_kind);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      hist_source_q <= '0;
      for (int d = 0; d < History; d++) begin
        hist_word_q[d] <= '0;
      end
    end else begin
      hist_source_q  <= {hist_source_q[History-2:0], op_source};
      hist_word_q[0] <= op_word;
      for (int d = 1; d < History; d++) begin
        hist_word_q[d] <= hist_word_q[d-1];
      end
    end
  end

  // A word is quiet when no source on it entered in the last L - 1 cycles, so the tile holds it
  always_comb begin
    for (int w = 0; w < Words; w++) begin
      quiet[w] = 1'b1;
      for (int d = 0; d < History; d++) begin
        if (hist_source_q[d] && hist_word_q[d] == word_addr_t'(w)) begin
          quiet[w] = 1'b0;
        end
      end
    end
  end

  // Responses, CPU read data, busy, refusals and the array equal the model
  if (CheckOrder) begin : g_order
    if (CheckResponse) begin : g_response
      ResponseValid_A :
      assert property (@(posedge clk_i) !rst_n || rsp_valid == exp_valid);
      ResponseError_A :
      assert property (@(posedge clk_i) !rst_n || !exp_valid || rsp_error == exp_error);
      ResponseResult_A :
      assert property (@(posedge clk_i) !rst_n || !exp_valid || rsp_result == exp_result);
      ResponsePred_A :
      assert property (@(posedge clk_i) !rst_n || !exp_valid || rsp_pred == exp_pred);
    end
    if (CheckCpu) begin : g_cpu
      ReadData_A :
      assert property (@(posedge clk_i) !rst_n || u_dut.cpu_rdata == exp_rdata);
      ReadDataPort_A :
      assert property (@(posedge clk_i)
        !rst_n || !(psel && penable && !pwrite && pready && paddr inside {12'h02C, 12'h030})
        || prdata == (paddr == 12'h030 ? exp_rdata[WordWidth-1:HalfWidth]
                                       : exp_rdata[HalfWidth-1:0]));
      Busy_A :
      assert property (@(posedge clk_i) !rst_n || u_dut.busy == exp_busy);
    end

    if (CheckRefusal) begin : g_refusal
      CmdRefused_A :
      assert property (@(posedge clk_i) !rst_n || !cmd_write || pslverr == cmd_refused);
    end

    // Carry each request's action and old halves to its X cycle, four cycles on
    localparam int unsigned ToX = 4;

    logic    [ToX-1:0] x_request_q;
    action_t           x_action_q              [ToX];
    half_t             x_old_lo_q              [ToX];
    half_t             x_old_hi_q              [ToX];
    logic              x_inputs_match;
    logic              x_matched_q = 1'b1;
    logic              x_matched_past_q = 1'b1;

    always_ff @(posedge clk_i) begin
      if (!rst_n) begin
        x_request_q <= '0;
      end else begin
        x_request_q <= {x_request_q[ToX-2:0], op_valid && op_kind == KIND_REQUEST};
      end
      x_action_q[0] <= exp_action;
      x_old_lo_q[0] <= exp_old_lo;
      x_old_hi_q[0] <= exp_old_hi;
      for (int d = 1; d < ToX; d++) begin
        x_action_q[d] <= x_action_q[d-1];
        x_old_lo_q[d] <= x_old_lo_q[d-1];
        x_old_hi_q[d] <= x_old_hi_q[d-1];
      end
    end

    assign x_inputs_match = !rst_n || !x_request_q[ToX-1]
        || (u_dut.u_execute.x_stage.action == x_action_q[ToX-1]
            && u_dut.u_execute.x_old_lo == x_old_lo_q[ToX-1]
            && u_dut.u_execute.x_old_hi == x_old_hi_q[ToX-1]);

    if (CheckAluInputs) begin : g_inputs
      AluInputs_A :
      assert property (@(posedge clk_i) x_inputs_match);
    end

    // The stage and the model run their own instances of tcms_salu_alu and tcms_salu_result,
    // which are combinational. Equal inputs therefore give equal outputs in every trace, and
    // the harness assumes it so that the solver does not have to prove it for every copy.
    localparam int unsigned ToW = ToX + 1;

    half_t x_alu_lo_q[ToX];
    half_t x_alu_hi_q[ToX];
    pred_t x_pred_q  [ToX];
    out_t  w_out_q   [ToW];
    half_t w_old_lo_q[ToW];
    half_t w_old_hi_q[ToW];
    half_t w_new_lo_q[ToW];
    half_t w_new_hi_q[ToW];
    pred_t w_pred_q  [ToW];
    half_t w_result_q[ToW];

    always_ff @(posedge clk_i) begin
      x_alu_lo_q[0] <= exp_alu_lo;
      x_alu_hi_q[0] <= exp_alu_hi;
      x_pred_q[0]   <= exp_pred_now;
      for (int d = 1; d < ToX; d++) begin
        x_alu_lo_q[d] <= x_alu_lo_q[d-1];
        x_alu_hi_q[d] <= x_alu_hi_q[d-1];
        x_pred_q[d]   <= x_pred_q[d-1];
      end
      w_out_q[0]    <= exp_action.out;
      w_old_lo_q[0] <= exp_old_lo;
      w_old_hi_q[0] <= exp_old_hi;
      w_new_lo_q[0] <= exp_new_lo;
      w_new_hi_q[0] <= exp_new_hi;
      w_pred_q[0]   <= exp_pred_now;
      w_result_q[0] <= exp_result_now;
      for (int d = 1; d < ToW; d++) begin
        w_out_q[d]    <= w_out_q[d-1];
        w_old_lo_q[d] <= w_old_lo_q[d-1];
        w_old_hi_q[d] <= w_old_hi_q[d-1];
        w_new_lo_q[d] <= w_new_lo_q[d-1];
        w_new_hi_q[d] <= w_new_hi_q[d-1];
        w_pred_q[d]   <= w_pred_q[d-1];
        w_result_q[d] <= w_result_q[d-1];
      end
    end

    if (AssumeConsistent) begin : g_consistent
      AluConsistent_M :
      assume property (@(posedge clk_i)
          !(u_dut.u_execute.x_stage.action == x_action_q[ToX-1]
            && u_dut.u_execute.x_old_lo == x_old_lo_q[ToX-1]
            && u_dut.u_execute.x_old_hi == x_old_hi_q[ToX-1])
          || (u_dut.u_execute.x_new_lo == x_alu_lo_q[ToX-1]
              && u_dut.u_execute.x_new_hi == x_alu_hi_q[ToX-1]
              && u_dut.u_execute.x_pred == x_pred_q[ToX-1]));

      ResultConsistent_M :
      assume property (@(posedge clk_i)
          !(u_dut.u_execute.w_stage.out == w_out_q[ToW-1]
            && u_dut.u_execute.w_stage.old_lo == w_old_lo_q[ToW-1]
            && u_dut.u_execute.w_stage.old_hi == w_old_hi_q[ToW-1]
            && u_dut.u_execute.w_stage.new_lo == w_new_lo_q[ToW-1]
            && u_dut.u_execute.w_stage.new_hi == w_new_hi_q[ToW-1]
            && u_dut.u_execute.w_stage.pred == w_pred_q[ToW-1])
          || u_dut.u_execute.w_result == w_result_q[ToW-1]);
    end

    // The stage copies an accepted APPLY into its table one cycle after the model does
    logic state_match;
    logic state_matched_q = 1'b1;
    logic state_matched_past_q = 1'b1;

    always_comb begin
      state_match = u_dut.u_regs.stage_q == exp_stage
          && u_dut.u_regs.cpu_addr_q == exp_cpu_addr
          && u_dut.u_regs.fill_count_q == exp_fill_count
          && {u_dut.u_regs.wdata_hi_q, u_dut.u_regs.wdata_lo_q} == exp_wdata;
      for (int k = 0; k < Programs; k++) begin
        if (u_dut.u_decode.copy_q && u_dut.u_decode.copy_prog_q == prog_num_t'(k)) begin
          state_match &= u_dut.u_regs.stage_q == exp_table[k];
        end else begin
          state_match &= u_dut.u_decode.table_q[k] == exp_table[k];
        end
      end
      state_match |= !rst_n;
    end

    if (CheckState) begin : g_state
      RegisterState_A :
      assert property (@(posedge clk_i) state_match);

      if (AssumeLemmas) begin : g_lemma
        always_ff @(posedge clk_i) begin
          state_matched_q      <= state_match;
          state_matched_past_q <= state_matched_q && state_matched_past_q;
        end

        RegisterStateBefore_M :
        assume property (@(posedge clk_i) state_matched_past_q);
      end
    end

    // A first failure is still found with the check holding in every step before it, so the
    // assumption, two steps behind, hides none. One step behind it would reach the step checked.
    if (CheckAluInputs && AssumeLemmas) begin : g_lemma
      always_ff @(posedge clk_i) begin
        x_matched_q      <= x_inputs_match;
        x_matched_past_q <= x_matched_q && x_matched_past_q;
      end

      AluInputsBefore_M :
      assume property (@(posedge clk_i) x_matched_past_q);
    end

    for (genvar w = 0; w < Words; w++) begin : g_word
      if (CheckArray) begin : g_check
        ArrayWord_A :
        assert property (@(posedge clk_i)
          !rst_n || !u_dut.array_ready || !quiet[w]
          || word_t'(u_dut.u_array.u_ram.g_flops.mem_q[w]) == exp_array[w]);
      end
    end
  end

  // Give every datapath instance operands within the operation width, and its results stay
  // within it. The free instance proves it, and the stage's instance in X assumes it.
  function automatic logic fits(action_t action, half_t old_lo, half_t old_hi);
    half_t mask;
    mask = width_mask(action.width);
    return ((action.a | action.b | action.k0 | action.k1 | old_lo) & ~mask) == '0
        && (action.width == WIDTH_64 || old_hi == '0);
  endfunction

  function automatic logic fitted(width_e width, half_t new_lo, half_t new_hi);
    return (new_lo & ~width_mask(width)) == '0 && (width == WIDTH_64 || new_hi == '0);
  endfunction

  if (CheckAluFit) begin : g_alu_fit
    (* anyseq *)wire action_t fit_action;
    (* anyseq *)wire half_t   fit_old_lo;
    (* anyseq *)wire half_t   fit_old_hi;
    half_t        fit_new_lo;
    half_t        fit_new_hi;
    pred_t        fit_pred;

    tcms_salu_alu u_alu_fit (
        .action_i(fit_action),
        .old_lo_i(fit_old_lo),
        .old_hi_i(fit_old_hi),
        .new_lo_o(fit_new_lo),
        .new_hi_o(fit_new_hi),
        .pred_o  (fit_pred)
    );

    AluFits_A :
    assert property (@(posedge clk_i) !fits(
        fit_action, fit_old_lo, fit_old_hi
    ) || fitted(
        fit_action.width, fit_new_lo, fit_new_hi
    ));
  end

  if (AssumeAluFit) begin : g_assume_fit
    AluFits_M :
    assume property (@(posedge clk_i) !fits(
        u_dut.u_execute.x_stage.action, u_dut.u_execute.x_old_lo, u_dut.u_execute.x_old_hi
    ) || fitted(
        u_dut.u_execute.x_stage.action.width, u_dut.u_execute.x_new_lo, u_dut.u_execute.x_new_hi
    ));
  end

  // Follow the ops that the covers look for to the cycle in which their checks fall
  logic       [Latency-1:0] dist4_q;
  logic       [Latency-1:0] cpu_read_q;
  logic       [Latency-1:0] fill_q;
  logic                     same_run;
  logic       [        1:0] run_length_q;
  logic                     run_end;
  logic       [        4:0] run_q;
  logic                     run_quiet_q;
  logic                     run_wrote_q;
  word_addr_t               run_word_q;
  logic                     run_write;
  logic                     ready_q;

  assign same_run = op_valid && op_kind == KIND_REQUEST && op_changes && hist_source_q[0]
      && hist_word_q[0] == op_word;
  assign run_end = run_length_q == 2'd3 && !same_run && !(op_valid && op_kind == KIND_REQUEST
      && op_word == hist_word_q[0]);
  assign run_write = u_dut.ram_we && u_dut.ram_waddr == run_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      dist4_q      <= '0;
      cpu_read_q   <= '0;
      fill_q       <= '0;
      run_length_q <= '0;
      run_q        <= '0;
      run_quiet_q  <= 1'b0;
      run_wrote_q  <= 1'b0;
      run_word_q   <= '0;
      ready_q      <= 1'b0;
    end else begin
      // Request four cycles after a source on its word, with none between
      dist4_q <= {
        dist4_q[Latency-2:0],
        op_valid && op_kind == KIND_REQUEST && hist_source_q[3] && hist_word_q[3] == op_word
            && !(hist_source_q[0] && hist_word_q[0] == op_word)
            && !(hist_source_q[1] && hist_word_q[1] == op_word)
            && !(hist_source_q[2] && hist_word_q[2] == op_word)
      };
      cpu_read_q <= {
        cpu_read_q[Latency-2:0], op_valid && op_kind inside {KIND_READ, KIND_READ_CLEAR}
      };
      fill_q <= {fill_q[Latency-2:0], op_valid && op_kind == KIND_FILL};

      // Three changing requests on one word, then no request on it
      if (op_valid && op_kind == KIND_REQUEST && op_changes) begin
        run_length_q <= same_run ? (run_length_q == 2'd3 ? 2'd3 : run_length_q + 2'd1) : 2'd1;
      end else begin
        run_length_q <= '0;
      end
      run_q <= {run_q[3:0], run_end};
      if (run_end) begin
        run_word_q <= hist_word_q[0];
      end

      // The run's first two W cycles write nothing to its word, and its third writes it
      if (run_q[1]) begin
        run_quiet_q <= !run_write;
      end else if (run_q[2]) begin
        run_quiet_q <= run_quiet_q && !run_write;
      end
      if (run_q[3]) begin
        run_wrote_q <= run_write;
      end
      ready_q <= u_dut.array_ready;
    end
  end

  ClearDone_C :
  cover property (@(posedge clk_i) rst_n && u_dut.array_ready && !ready_q);
  RequestChecked_C :
  cover property (@(posedge clk_i) rst_n && rsp_valid && !rsp_error);
  Distance4_C :
  cover property (@(posedge clk_i) rst_n && dist4_q[Latency-1]);
  CombinedRun_C :
  cover property (@(posedge clk_i) rst_n && run_q[4] && run_quiet_q && run_wrote_q);
  CpuRead_C :
  cover property (@(posedge clk_i) rst_n && cpu_read_q[Latency-1]);
  FillWord_C :
  cover property (@(posedge clk_i) rst_n && fill_q[Latency-1]);
  RegionMove_C :
  cover property (@(posedge clk_i) rst_n && apply_moves && u_dut.array_ready);

endmodule

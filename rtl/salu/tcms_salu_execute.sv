// Stateful stage execute unit

`include "tcms_assert.svh"

module tcms_salu_execute
  import tcms_salu_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             test_en_i,
    input  hazard_op_t       op_m_i,
    input  word_t            ram_rdata_i,
    output logic             ram_we_o,
    output word_addr_t       ram_waddr_o,
    output word_t            ram_wdata_o,
    output logic       [1:0] ram_wmask_o,
    output response_t        rsp_o,
    output cpu_done_t        cpu_done_o
);

  // Op in X
  typedef struct packed {
    op_kind_e   kind;
    word_addr_t word;
    offset_t    offset;
    action_t    action;
    word_t      insert;        // field mask of a request, new word of a CPU op
    word_t      candidate;     // word before the op, unless base_from_w
    half_t      candidate_lo;  // candidate field, lo half
    logic       base_from_w;
    logic       field_from_w;
    logic       last;
  } x_stage_t;

  // Op in W
  typedef struct packed {
    op_kind_e   kind;
    word_addr_t word;
    offset_t    offset;
    width_e     width;
    out_t       out;
    pred_t      pred;
    half_t      old_lo;    // whole old word for a CPU op
    half_t      old_hi;
    half_t      new_lo;
    half_t      new_hi;
    word_t      new_word;
    logic       last;
  } w_stage_t;

  // Response payload
  typedef struct packed {
    half_t result;
    pred_t pred;
    logic  error;
  } result_t;

  // M stage
  word_t                m_candidate;
  half_t                m_shifted;
  x_stage_t             m_next;
  candidate_sel_t       m_select;

  // X stage
  logic                 x_valid_q;
  x_stage_t             x_stage;
  logic                 x_clk;
  logic                 x_is_request;
  logic                 x_wide;
  half_t                x_candidate_hi;
  half_t                x_old_lo;
  half_t                x_old_hi;
  half_t                x_new_lo;
  half_t                x_new_hi;
  pred_t                x_pred;
  word_t                x_base;
  word_t                x_spread;
  word_t                x_insert_mask;
  word_t                x_insert_base;
  w_stage_t             x_next;

  // W stage
  logic                 w_valid_q;
  w_stage_t             w_stage;
  logic                 w_clk;
  logic                 w_source;
  logic           [1:0] w_changed;
  logic           [1:0] w_dirty;
  logic           [1:0] w_pending_q;
  logic           [1:0] w_pending_d;
  logic                 w_combine;
  logic                 w_write;
  logic                 w_respond;
  half_t                w_result;
  result_t              w_payload;

  // History register
  logic                 h_valid_q;
  word_t                h_word;
  logic                 h_clk;

  // Response register
  logic                 rsp_valid_q;
  result_t              rsp_payload;
  logic                 rsp_clk;

  // M stage

  assign m_select = op_m_i.forward.candidate;

  // Build the candidate word from the youngest source ahead
  assign m_candidate = ({WordWidth{m_select.execute}} & x_stage.insert)
                     | ({WordWidth{m_select.write}} & w_stage.new_word)
                     | ({WordWidth{m_select.history}} & h_word)
                     | ({WordWidth{m_select.ram}} & ram_rdata_i);

  // Extract the candidate field, right-aligned. A 64-bit entry has offset 0,
  // so its lo half falls out of the same shift.
  assign m_shifted = half_t'(m_candidate >> op_m_i.op.offset);

  always_comb begin
    m_next              = '0;
    m_next.kind         = op_m_i.op.kind;
    m_next.word         = op_m_i.op.word;
    m_next.offset       = op_m_i.op.offset;
    m_next.action       = op_m_i.op.action;
    m_next.insert       = (op_m_i.op.kind == KIND_REQUEST) ? op_m_i.op.mask : op_m_i.op.data;
    m_next.candidate    = m_candidate;
    m_next.candidate_lo = m_shifted & width_mask(op_m_i.op.action.width);
    m_next.base_from_w  = op_m_i.forward.base_from_w;
    m_next.field_from_w = op_m_i.forward.field_from_w;
    m_next.last         = op_m_i.op.last;
  end

  // Register into X
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= op_m_i.op.valid;
    end
  end

  tcms_clock_gate u_x_gate (
      .clk_i    (clk_i),
      .en_i     (op_m_i.op.valid),
      .test_en_i(test_en_i),
      .clk_o    (x_clk)
  );

  tcms_pipe_reg #(
      .T(x_stage_t)
  ) u_x_stage (
      .clk_i(x_clk),
      .en_i (op_m_i.op.valid),
      .d_i  (m_next),
      .q_o  (x_stage)
  );

  // X stage

  assign x_is_request = x_stage.kind == KIND_REQUEST;
  assign x_wide = x_stage.action.width == WIDTH_64;
  assign x_candidate_hi = x_wide ? x_stage.candidate[WordWidth-1:HalfWidth] : '0;

  // Take the field of a request on the same field in W. This select and the
  // ALUs behind it are the loop that must close in one cycle.
  assign x_old_lo = x_stage.field_from_w ? w_stage.new_lo : x_stage.candidate_lo;
  assign x_old_hi = x_stage.field_from_w ? w_stage.new_hi : x_candidate_hi;

  tcms_salu_alu u_alu (
      .action_i(x_stage.action),
      .old_lo_i(x_old_lo),
      .old_hi_i(x_old_hi),
      .new_lo_o(x_new_lo),
      .new_hi_o(x_new_hi),
      .pred_o  (x_pred)
  );

  // Take the base word from W when it holds a source on the same word
  assign x_base = x_stage.base_from_w ? w_stage.new_word : x_stage.candidate;

  // Spread the new field over every slot of its width
  always_comb begin
    unique case (x_stage.action.width)
      WIDTH_1:  x_spread = {64{x_new_lo[0]}};
      WIDTH_8:  x_spread = {8{x_new_lo[7:0]}};
      WIDTH_16: x_spread = {4{x_new_lo[15:0]}};
      WIDTH_32: x_spread = {2{x_new_lo}};
      default:  x_spread = {x_new_hi, x_new_lo};
    endcase
  end

  // Merge the field into the base word. A CPU op has no field, and its new
  // word replaces the base word whole.
  assign x_insert_mask = x_is_request ? x_stage.insert : '0;
  assign x_insert_base = x_is_request ? x_base : x_stage.insert;

  always_comb begin
    x_next          = '0;
    x_next.kind     = x_stage.kind;
    x_next.word     = x_stage.word;
    x_next.offset   = x_stage.offset;
    x_next.width    = x_stage.action.width;
    x_next.out      = x_stage.action.out;
    x_next.pred     = x_pred;
    x_next.old_lo   = x_is_request ? x_old_lo : x_base[HalfWidth-1:0];
    x_next.old_hi   = x_is_request ? x_old_hi : x_base[WordWidth-1:HalfWidth];
    x_next.new_lo   = x_new_lo;
    x_next.new_hi   = x_new_hi;
    x_next.new_word = (x_insert_base & ~x_insert_mask) | (x_spread & x_insert_mask);
    x_next.last     = x_stage.last;
  end

  // Register into W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else begin
      w_valid_q <= x_valid_q;
    end
  end

  tcms_clock_gate u_w_gate (
      .clk_i    (clk_i),
      .en_i     (x_valid_q),
      .test_en_i(test_en_i),
      .clk_o    (w_clk)
  );

  tcms_pipe_reg #(
      .T(w_stage_t)
  ) u_w_stage (
      .clk_i(w_clk),
      .en_i (x_valid_q),
      .d_i  (x_next),
      .q_o  (w_stage)
  );

  // W stage

  assign w_source = w_valid_q && is_source(w_stage.kind);

  // Find the halves that the op changed
  always_comb begin
    w_changed = 2'b00;
    unique case (w_stage.kind)
      KIND_REQUEST: begin
        if (w_stage.width == WIDTH_64) begin
          w_changed = {w_stage.old_hi != w_stage.new_hi, w_stage.old_lo != w_stage.new_lo};
        end else if (w_stage.old_lo != w_stage.new_lo) begin
          w_changed = w_stage.offset[OffsetWidth-1] ? 2'b10 : 2'b01;
        end
      end
      KIND_READ_CLEAR: w_changed = {w_stage.old_hi != '0, w_stage.old_lo != '0};
      KIND_WRITE, KIND_FILL: w_changed = 2'b11;
      default: w_changed = 2'b00;
    endcase
  end

  assign w_dirty = w_changed | w_pending_q;

  // Hand the change to a request on the same word right behind, which writes
  // it with its own. The RAM then holds the word before that request, so
  // only the dirty halves need writing.
  assign w_combine = x_valid_q && x_is_request && x_stage.base_from_w;
  assign w_write = w_source && w_dirty != 2'b00 && !w_combine;
  assign w_pending_d = (w_source && w_combine) ? w_dirty : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_pending_q <= 2'b00;
    end else begin
      w_pending_q <= w_pending_d;
    end
  end

  assign ram_we_o    = w_write;
  assign ram_waddr_o = w_stage.word;
  assign ram_wdata_o = w_stage.new_word;
  assign ram_wmask_o = w_dirty;

  // Select the result
  tcms_salu_result u_result (
      .out_i   (w_stage.out),
      .old_lo_i(w_stage.old_lo),
      .old_hi_i(w_stage.old_hi),
      .new_lo_i(w_stage.new_lo),
      .new_hi_i(w_stage.new_hi),
      .pred_i  (w_stage.pred),
      .result_o(w_result)
  );

  assign w_respond = w_valid_q && w_stage.kind inside {KIND_REQUEST, KIND_ERROR};

  always_comb begin
    w_payload = '0;
    if (w_stage.kind == KIND_ERROR) begin
      w_payload.error = 1'b1;
    end else begin
      w_payload.result = w_result;
      w_payload.pred   = w_stage.pred;
    end
  end

  // Report a CPU op with its old word
  always_comb begin
    cpu_done_o = '0;
    cpu_done_o.valid = w_valid_q && w_stage.kind inside {KIND_READ, KIND_WRITE, KIND_READ_CLEAR,
                                                         KIND_FILL};
    cpu_done_o.kind = w_stage.kind;
    cpu_done_o.rdata = {w_stage.old_hi, w_stage.old_lo};
    cpu_done_o.last = w_stage.last;
  end

  // History and response registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h_valid_q   <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      h_valid_q   <= w_source;
      rsp_valid_q <= w_respond;
    end
  end

  tcms_clock_gate u_h_gate (
      .clk_i    (clk_i),
      .en_i     (w_source),
      .test_en_i(test_en_i),
      .clk_o    (h_clk)
  );

  tcms_pipe_reg #(
      .T(word_t)
  ) u_h_word (
      .clk_i(h_clk),
      .en_i (w_source),
      .d_i  (w_stage.new_word),
      .q_o  (h_word)
  );

  tcms_clock_gate u_rsp_gate (
      .clk_i    (clk_i),
      .en_i     (w_respond),
      .test_en_i(test_en_i),
      .clk_o    (rsp_clk)
  );

  tcms_pipe_reg #(
      .T(result_t)
  ) u_rsp (
      .clk_i(rsp_clk),
      .en_i (w_respond),
      .d_i  (w_payload),
      .q_o  (rsp_payload)
  );

  always_comb begin
    rsp_o        = '0;
    rsp_o.valid  = rsp_valid_q;
    rsp_o.result = rsp_payload.result;
    rsp_o.pred   = rsp_payload.pred;
    rsp_o.error  = rsp_payload.error;
  end

  // Assertions

`ifdef TCMS_SVA_ON
  word_addr_t       h_word_addr_q;
  logic       [1:0] valid_track_q;
  logic       [2:0] respond_track_q;
  logic             x_known_in_x;
  logic             x_word_in_w;
  logic             x_field_in_w;

  // Keep the address of H for the checks below
  always_ff @(posedge clk_i) begin
    if (w_source) begin
      h_word_addr_q <= w_stage.word;
    end
  end

  // Compare the op in X with the op in W
  assign x_word_in_w = w_source && w_stage.word == x_stage.word;
  assign x_field_in_w = x_word_in_w && w_stage.kind == KIND_REQUEST
                        && w_stage.offset == x_stage.offset
                        && w_stage.width == x_stage.action.width;
  assign x_known_in_x = x_valid_q && is_known_word(x_stage.kind);

  // Follow each op from M to the response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_track_q   <= '0;
      respond_track_q <= '0;
    end else begin
      valid_track_q <= {valid_track_q[0], op_m_i.op.valid};
      respond_track_q <= {
        respond_track_q[1:0], op_m_i.op.valid && op_m_i.op.kind inside {KIND_REQUEST, KIND_ERROR}
      };
    end
  end
`endif

  // Forward sources are where the hazard unit expects them
  `TCMS_ASSERT(CandidateExclusive_A, op_m_i.op.valid |-> $onehot0(m_select))
  `TCMS_ASSERT(
      ForwardFromExecute_A,
      op_m_i.op.valid && m_select.execute |-> x_known_in_x && x_stage.word == op_m_i.op.word)
  `TCMS_ASSERT(ForwardFromWrite_A,
               op_m_i.op.valid && m_select.write |-> w_source && w_stage.word == op_m_i.op.word)
  `TCMS_ASSERT(ForwardFromHistory_A,
               op_m_i.op.valid && m_select.history |-> h_valid_q && h_word_addr_q == op_m_i.op.word)
  `TCMS_ASSERT(BaseFromWrite_A, x_valid_q && x_stage.base_from_w |-> x_word_in_w)
  `TCMS_ASSERT(FieldFromWrite_A, x_valid_q && x_stage.field_from_w |-> x_is_request && x_field_in_w)
  `TCMS_ASSERT(ErrorNoForward_A,
               op_m_i.op.valid && op_m_i.op.kind == KIND_ERROR |-> op_m_i.forward == '0)
  `TCMS_ASSERT(CpuOpNoField_A,
               op_m_i.op.valid && op_m_i.op.kind != KIND_REQUEST |-> !op_m_i.forward.field_from_w)

  // Old words are known wherever they are used
  `TCMS_ASSERT(ReadDataKnown_A, op_m_i.op.valid && m_select.ram |-> !$isunknown(ram_rdata_i))
  `TCMS_ASSERT(OldFieldKnown_A, x_valid_q && x_is_request |-> !$isunknown({x_old_lo, x_old_hi,
                                                                           x_base}))

  // Writes
  `TCMS_ASSERT(WriteOrPass_A, !(w_write && w_pending_d != 2'b00))
  `TCMS_ASSERT(PendingOnRequest_A,
               w_pending_q != 2'b00 |-> w_valid_q && w_stage.kind == KIND_REQUEST)
  `TCMS_ASSERT(WriteOnlySource_A, ram_we_o |-> w_source)
  `TCMS_ASSERT(WriteKnown_A, ram_we_o |-> !$isunknown({ram_waddr_o, ram_wmask_o, ram_wdata_o}))
  `TCMS_ASSERT(WriteRange_A, ram_we_o |-> int'(ram_waddr_o) < tcms_salu_cfg_pkg::Words)
  `TCMS_ASSERT(CpuWriteAlwaysWrites_A,
               w_valid_q && w_stage.kind inside {KIND_WRITE, KIND_FILL} && !w_combine |-> ram_we_o)
  `TCMS_ASSERT_KNOWN(WriteEnableKnown_A, ram_we_o)

  // Order and latency
  `TCMS_ASSERT(OrderIntoW_A, w_valid_q == valid_track_q[1])
  `TCMS_ASSERT(OrderWord_A, w_valid_q |-> w_stage.word == $past(op_m_i.op.word, 2))
  `TCMS_ASSERT(OrderKind_A, w_valid_q |-> w_stage.kind == $past(op_m_i.op.kind, 2))
  `TCMS_ASSERT(ResponseLatency_A, rsp_o.valid == respond_track_q[2])
  `TCMS_ASSERT(ErrorResponse_A,
               rsp_o.valid && rsp_o.error |-> rsp_o.result == '0 && rsp_o.pred == '0)
  `TCMS_ASSERT(PredOneHot_A, rsp_o.valid && !rsp_o.error |-> $onehot(rsp_o.pred))
  `TCMS_ASSERT(RspKnown_A, rsp_o.valid |-> !$isunknown(rsp_o))
  `TCMS_ASSERT(CpuDoneKnown_A, cpu_done_o.valid |-> !$isunknown(cpu_done_o))
  `TCMS_ASSERT_KNOWN(RspValidKnown_A, rsp_o.valid)
  `TCMS_ASSERT_KNOWN(CpuDoneValidKnown_A, cpu_done_o.valid)

  // Write combining cases
  `TCMS_COVER(CombineRequest_C, w_source && w_combine && w_dirty != 2'b00)
  `TCMS_COVER(CombineFromCpu_C, w_combine && w_valid_q && is_known_word(w_stage.kind))
  `TCMS_COVER(WriteInherited_C, w_write && w_pending_q != 2'b00)
  `TCMS_COVER(NoChangeNoWrite_C, w_source && w_dirty == 2'b00)
  `TCMS_COVER(HighHalfOnly_C, w_write && ram_wmask_o == 2'b10)
  `TCMS_COVER(LoopForward_C, x_valid_q && x_stage.field_from_w)

endmodule

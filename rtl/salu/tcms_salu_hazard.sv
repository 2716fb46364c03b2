// Stateful stage hazard unit

`include "tcms_assert.svh"

module tcms_salu_hazard
  import tcms_salu_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       test_en_i,
    input  op_t        op_r_i,
    output logic       ram_re_o,
    output word_addr_t ram_raddr_o,
    output hazard_op_t op_m_o
);

  // Op in M
  logic       m_valid_q;
  hazard_op_t m_op;
  logic       m_clk;

  // Sources in X and W
  logic       x_source_q;
  word_addr_t x_word;
  logic       w_source_q;
  word_addr_t w_word;

  // Compares against the ops ahead
  logic       needs_old;
  logic       is_request;
  logic       same_word_1;
  logic       known_word_1;
  logic       same_field_1;
  logic       same_word_2;
  logic       same_word_3;
  logic       skip_read;
  forward_t   forward;
  hazard_op_t r_op;

  // Compare the op in R with the ops in M, X and W
  assign needs_old = op_r_i.valid && needs_old_word(op_r_i.kind);
  assign is_request = op_r_i.valid && op_r_i.kind == KIND_REQUEST;

  assign same_word_1 = m_valid_q && is_source(m_op.op.kind) && m_op.op.word == op_r_i.word;
  assign known_word_1 = same_word_1 && is_known_word(m_op.op.kind);
  assign same_field_1 = same_word_1 && m_op.op.kind == KIND_REQUEST
                        && m_op.op.offset == op_r_i.offset
                        && m_op.op.action.width == op_r_i.action.width;
  assign same_word_2 = x_source_q && x_word == op_r_i.word;
  assign same_word_3 = w_source_q && w_word == op_r_i.word;

  // Skip the read when a source ahead supplies the field
  assign skip_read = same_word_2 || same_word_3 || known_word_1 || (is_request && same_field_1);

  assign ram_re_o = needs_old && !skip_read;
  assign ram_raddr_o = op_r_i.word;

  // Pick the youngest source of the candidate word. A request whose field
  // comes from the op in W takes its base word from there too, so it needs
  // no candidate.
  always_comb begin
    forward = '0;
    forward.field_from_w = is_request && same_field_1;
    forward.base_from_w = needs_old && same_word_1;
    forward.candidate.ram = ram_re_o;
    forward.candidate.execute = needs_old && !forward.field_from_w && known_word_1;
    forward.candidate.write = needs_old && !forward.field_from_w && !known_word_1 && same_word_2;
    forward.candidate.history = needs_old && !forward.field_from_w && !known_word_1
                                && !same_word_2 && same_word_3;
  end

  assign r_op.op      = op_r_i;
  assign r_op.forward = forward;

  // Register the op and its selects into M
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= op_r_i.valid;
    end
  end

  tcms_clock_gate u_m_gate (
      .clk_i    (clk_i),
      .en_i     (op_r_i.valid),
      .test_en_i(test_en_i),
      .clk_o    (m_clk)
  );

  tcms_pipe_reg #(
      .T(hazard_op_t)
  ) u_m_op (
      .clk_i(m_clk),
      .en_i (op_r_i.valid),
      .d_i  (r_op),
      .q_o  (m_op)
  );

  always_comb begin
    op_m_o          = m_op;
    op_m_o.op.valid = m_valid_q;
  end

  // Track the words of the sources in X and W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_source_q <= 1'b0;
      w_source_q <= 1'b0;
    end else begin
      x_source_q <= m_valid_q && is_source(m_op.op.kind);
      w_source_q <= x_source_q;
    end
  end

  tcms_pipe_reg #(
      .T(word_addr_t)
  ) u_x_word (
      .clk_i(clk_i),
      .en_i (m_valid_q && is_source(m_op.op.kind)),
      .d_i  (m_op.op.word),
      .q_o  (x_word)
  );

  tcms_pipe_reg #(
      .T(word_addr_t)
  ) u_w_word (
      .clk_i(clk_i),
      .en_i (x_source_q),
      .d_i  (x_word),
      .q_o  (w_word)
  );

  // A tile returns an unknown word when one word is read and written on one
  // edge. Every write comes from a source in W, so the read must miss them.
  `TCMS_ASSERT(NoReadOfWrittenWord_A, ram_re_o |-> !(w_source_q && w_word == ram_raddr_o))

  // Selects
  `TCMS_ASSERT(CandidateExclusive_A, $onehot0(forward.candidate))
  `TCMS_ASSERT(CandidateOnlyForOldWord_A, forward.candidate != '0 |-> needs_old)
  `TCMS_ASSERT(FieldImpliesWord_A, forward.field_from_w |-> forward.base_from_w && is_request)
  `TCMS_ASSERT(ReadOnlyForOldWord_A, ram_re_o |-> needs_old)
  `TCMS_ASSERT(OldWordSupplied_A, needs_old |-> forward.candidate != '0 || forward.field_from_w)

  // Field layout from decode
`ifdef TCMS_SVA_ON
  word_t   field_mask;
  offset_t offset_low;

  // Rebuild the mask of a request's field and the offset bits below its width
  always_comb begin
    unique case (op_r_i.action.width)
      WIDTH_1: begin
        field_mask = word_t'(64'h1) << op_r_i.offset;
        offset_low = offset_t'(0);
      end
      WIDTH_8: begin
        field_mask = word_t'(64'hff) << op_r_i.offset;
        offset_low = offset_t'(7);
      end
      WIDTH_16: begin
        field_mask = word_t'(64'hffff) << op_r_i.offset;
        offset_low = offset_t'(15);
      end
      WIDTH_32: begin
        field_mask = word_t'(64'hffff_ffff) << op_r_i.offset;
        offset_low = offset_t'(31);
      end
      default: begin
        field_mask = '1;
        offset_low = offset_t'(63);
      end
    endcase
  end
`endif

  `TCMS_ASSERT(
      RequestWidthLegal_A,
      is_request |-> op_r_i.action.width inside {WIDTH_1, WIDTH_8, WIDTH_16, WIDTH_32, WIDTH_64})
  `TCMS_ASSERT(RequestOffsetAligned_A, is_request |-> (op_r_i.offset & offset_low) == '0)
  `TCMS_ASSERT(RequestMask_A, is_request |-> op_r_i.mask == field_mask)
  `TCMS_ASSERT(CpuOpWholeWord_A,
               needs_old && !is_request |-> op_r_i.offset == '0 && op_r_i.mask == '1)

  // Known control
  `TCMS_ASSERT_KNOWN(OpValidKnown_A, op_r_i.valid)
  `TCMS_ASSERT(OpKindKnown_A, op_r_i.valid |-> !$isunknown(op_r_i.kind))
  `TCMS_ASSERT(OpWordKnown_A, op_r_i.valid |-> !$isunknown(op_r_i.word))
  `TCMS_ASSERT(
      OpWordRange_A,
      op_r_i.valid && op_r_i.kind != KIND_ERROR |-> int'(op_r_i.word) < tcms_salu_cfg_pkg::Words)
  `TCMS_ASSERT_KNOWN(ReadKnown_A, ram_re_o)

  // Forwarding cases
  `TCMS_COVER(ForwardFromExecute_C, forward.candidate.execute)
  `TCMS_COVER(ForwardFromWrite_C, forward.candidate.write)
  `TCMS_COVER(ForwardFromHistory_C, forward.candidate.history)
  `TCMS_COVER(ForwardField_C, forward.field_from_w)
  `TCMS_COVER(ReadOtherField_C, ram_re_o && same_word_1 && is_request)

endmodule

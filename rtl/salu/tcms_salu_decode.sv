// Stage decode and program table

`include "tcms_assert.svh"

module tcms_salu_decode
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      test_en_i,
    // D stage
    input  request_t  req_i,
    input  cpu_op_t   cpu_i,
    // R stage
    output op_t       op_r_o,
    // Program changes
    input  prog_t     stage_i,
    input  logic      apply_i,
    input  prog_num_t apply_prog_i,
    output logic      apply_ok_o,
    output logic      stall_o,
    output prog_t     table_o     [Programs]
);

  localparam int unsigned EndWidth = BaseWidth + 1;
  localparam int unsigned CodeWidth = 3;
  localparam int unsigned StallCycles = RegionWindow - 1;
  localparam int unsigned ProgCountWidth = ProgWidth + 1;

  typedef logic [EndWidth-1:0] end_t;
  typedef logic [SizeWidth-1:0] size_t;

  // Region ends are summed at base width plus one, which holds any base plus a span the array can take
  `TCMS_ASSERT_INIT(WordAddrFitsBase_A, WordAddrWidth <= BaseWidth)
  `TCMS_ASSERT_INIT(IndexFitsSize_A, IndexWidth < (1 << SizeWidth))
  `TCMS_ASSERT_INIT(ProgramsFitNumber_A, Programs <= (1 << ProgWidth))
  `TCMS_ASSERT_INIT(WindowHasStall_A, RegionWindow >= 2)

  // Log2 of the words a region covers
  function automatic size_t region_words_log2(width_e width, size_t size_log2);
    size_t entries;
    entries = size_t'(entries_log2(width));
    return (size_log2 > entries) ? size_log2 - entries : '0;
  endfunction

  // End word of a region, one past its last word
  function automatic end_t region_end(logic [BaseWidth-1:0] base, width_e width, size_t size_log2);
    return end_t'(base) + (end_t'(1) << region_words_log2(width, size_log2));
  endfunction

  // Reserved codes
  function automatic logic sel_reserved(operand_sel_e sel);
    return CodeWidth'(sel) > CodeWidth'(SEL_ZERO);
  endfunction

  function automatic logic cond_reserved(operand_sel_e sel_a, operand_sel_e sel_b, cmp_e cmp);
    return sel_reserved(sel_a) || sel_reserved(sel_b) || (CodeWidth'(cmp) > CodeWidth'(CMP_SGE));
  endfunction

  function automatic logic alu_reserved(alu_op_e op, operand_sel_e sel_a, operand_sel_e sel_b);
    return sel_reserved(sel_a) || sel_reserved(sel_b) || (op > ALU_ANDN);
  endfunction

  // Program table
  prog_t                        table_q        [Programs];
  logic                         table_clk;
  logic                         copy_q;
  prog_num_t                    copy_prog_q;

  // APPLY checks
  logic                         apply_in_build;
  region_t                      apply_old;
  size_t                        stage_span;
  end_t                         stage_end;
  size_t                        table_span     [Programs];
  end_t                         table_end      [Programs];
  logic                         stage_reserved;
  logic                         stage_fits;
  logic       [   Programs-1:0] overlap;
  logic                         stage_valid;
  logic                         moves;
  logic                         move_now;
  logic       [StallCycles-1:0] stall_q;

  // Request decode
  logic                         req_in_build;
  prog_t                        entry_prog;
  region_t                      region;
  logic       [ IndexWidth-1:0] size_mask;
  logic                         req_error;
  word_addr_t                   entry_word;
  offset_t                      offset;
  offset_t                      offset_keep;
  word_t                        field_mask;
  half_t                        trunc;
  op_t                          req_op;
  op_t                          cpu_op;

  // D to R record
  op_t                          op_d;
  logic                         op_en;
  logic                         r_clk;
  op_t                          op_r;
  logic                         r_valid_q;

  // Check the staged program's codes and range
  always_comb begin
    stage_reserved = CodeWidth'(stage_i.region.width) > CodeWidth'(WIDTH_64);
    stage_reserved |= stage_i.region.size_log2 > size_t'(IndexWidth);
    stage_reserved |= cond_reserved(stage_i.cond0.sel_a, stage_i.cond0.sel_b, stage_i.cond0.cmp);
    stage_reserved |= cond_reserved(stage_i.cond1.sel_a, stage_i.cond1.sel_b, stage_i.cond1.cmp);
    stage_reserved |= alu_reserved(stage_i.lo1.op, stage_i.lo1.sel_a, stage_i.lo1.sel_b);
    stage_reserved |= alu_reserved(stage_i.lo2.op, stage_i.lo2.sel_a, stage_i.lo2.sel_b);
    stage_reserved |= alu_reserved(stage_i.hi1.op, stage_i.hi1.sel_a, stage_i.hi1.sel_b);
    stage_reserved |= alu_reserved(stage_i.hi2.op, stage_i.hi2.sel_a, stage_i.hi2.sel_b);
    stage_reserved |= CodeWidth'(stage_i.out.sel) > CodeWidth'(OUT_PRED);
  end

  // Keep a span above the array out of the sum, which is only base width plus one
  assign stage_span = region_words_log2(stage_i.region.width, stage_i.region.size_log2);
  assign stage_end = region_end(
      stage_i.region.base, stage_i.region.width, stage_i.region.size_log2
  );
  assign stage_fits = (stage_span <= size_t'(WordAddrWidth)) && (stage_end <= end_t'(Words));

  // Compare with every enabled program of another width
  for (genvar k = 0; k < Programs; k++) begin : g_overlap
    region_t other;
    assign other = table_q[k].region;
    assign table_span[k] = region_words_log2(other.width, other.size_log2);
    assign table_end[k] = region_end(other.base, other.width, other.size_log2);
    assign overlap[k] = other.enable && (other.width != stage_i.region.width) &&
        (end_t'(stage_i.region.base) < table_end[k]) && (end_t'(other.base) < stage_end);
  end

  // Leave out the program being replaced
  assign apply_in_build = {1'b0, apply_prog_i} < ProgCountWidth'(Programs);
  assign apply_old = apply_in_build ? table_q[apply_prog_i[ProgIndexWidth-1:0]].region : '0;

  always_comb begin
    logic [Programs-1:0] others;
    for (int k = 0; k < Programs; k++) begin
      others[k] = apply_prog_i != prog_num_t'(k);
    end
    stage_valid = !stage_reserved && stage_fits && !(|(overlap & others));
  end

  assign apply_ok_o = apply_i && apply_in_build && (!stage_i.region.enable || stage_valid);

  // Detect a region move
  assign moves = stage_i.region.enable && (!apply_old.enable ||
      (apply_old.width != stage_i.region.width) ||
      (apply_old.size_log2 != stage_i.region.size_log2) ||
      (apply_old.base != stage_i.region.base));
  assign move_now = apply_ok_o && moves;

  // Hold ready low through the window after a move
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      stall_q <= {stall_q[StallCycles-2:0], move_now};
    end
  end

  assign stall_o = move_now || (|stall_q);

  // Copy one cycle after the access, behind the last request with the old fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q      <= 1'b0;
      copy_prog_q <= '0;
    end else begin
      copy_q <= apply_ok_o;
      if (apply_ok_o) begin
        copy_prog_q <= apply_prog_i;
      end
    end
  end

  tcms_clock_gate u_table_gate (
      .clk_i    (clk_i),
      .en_i     (copy_q),
      .test_en_i(test_en_i),
      .clk_o    (table_clk)
  );

  for (genvar k = 0; k < Programs; k++) begin : g_table
    always_ff @(posedge table_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[k] <= '0;
      end else if (copy_q && copy_prog_q == prog_num_t'(k)) begin
        table_q[k] <= stage_i;
      end
    end
  end

  assign table_o = table_q;

  // Look up the request's program
  assign req_in_build = {1'b0, req_i.prog} < ProgCountWidth'(Programs);
  assign entry_prog = table_q[req_i.prog[ProgIndexWidth-1:0]];
  assign region = entry_prog.region;

  // Check the index against the region size
  always_comb begin
    for (int i = 0; i < IndexWidth; i++) begin
      size_mask[i] = size_t'(i) < region.size_log2;
    end
  end

  assign req_error  = !req_in_build || !region.enable || (|(req_i.index & ~size_mask));

  // Place the entry in its word
  assign entry_word = word_addr_t'(req_i.index >> entries_log2(region.width));

  always_comb begin
    unique case (region.width)
      WIDTH_1: begin
        offset      = req_i.index[OffsetWidth-1:0];
        offset_keep = 6'b111111;
      end
      WIDTH_8: begin
        offset      = {req_i.index[2:0], 3'b000};
        offset_keep = 6'b111000;
      end
      WIDTH_16: begin
        offset      = {req_i.index[1:0], 4'b0000};
        offset_keep = 6'b110000;
      end
      WIDTH_32: begin
        offset      = {req_i.index[0], 5'b00000};
        offset_keep = 6'b100000;
      end
      default: begin
        offset      = '0;
        offset_keep = '0;
      end
    endcase
  end

  // Mark the field's bits
  always_comb begin
    for (int i = 0; i < WordWidth; i++) begin
      field_mask[i] = (offset_t'(i) & offset_keep) == offset;
    end
  end

  // Build the request record with operands cut to the operation width
  assign trunc = width_mask(region.width);

  always_comb begin
    req_op              = '0;
    req_op.valid        = 1'b1;
    req_op.kind         = req_error ? KIND_ERROR : KIND_REQUEST;
    req_op.word         = word_addr_t'(region.base) + entry_word;
    req_op.offset       = offset;
    req_op.mask         = field_mask;
    req_op.action.width = region.width;
    req_op.action.cond0 = entry_prog.cond0;
    req_op.action.cond1 = entry_prog.cond1;
    req_op.action.lo1   = entry_prog.lo1;
    req_op.action.lo2   = entry_prog.lo2;
    req_op.action.hi1   = entry_prog.hi1;
    req_op.action.hi2   = entry_prog.hi2;
    req_op.action.out   = entry_prog.out;
    req_op.action.k0    = entry_prog.k0 & trunc;
    req_op.action.k1    = entry_prog.k1 & trunc;
    req_op.action.a     = req_i.a & trunc;
    req_op.action.b     = req_i.b & trunc;
  end

  // Build the CPU record, whole word and no action
  always_comb begin
    cpu_op              = '0;
    cpu_op.valid        = 1'b1;
    cpu_op.kind         = cpu_i.kind;
    cpu_op.word         = cpu_i.word;
    cpu_op.mask         = '1;
    cpu_op.action.width = WIDTH_64;
    cpu_op.data         = (cpu_i.kind inside {KIND_WRITE, KIND_FILL}) ? cpu_i.data : '0;
    cpu_op.last         = cpu_i.last;
  end

  // Register into R
  assign op_en = req_i.valid || cpu_i.valid;
  assign op_d  = req_i.valid ? req_op : cpu_op;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= op_en;
    end
  end

  tcms_clock_gate u_r_gate (
      .clk_i    (clk_i),
      .en_i     (op_en),
      .test_en_i(test_en_i),
      .clk_o    (r_clk)
  );

  tcms_pipe_reg #(
      .T(op_t)
  ) u_r_op (
      .clk_i(r_clk),
      .en_i (op_en),
      .d_i  (op_d),
      .q_o  (op_r)
  );

  always_comb begin
    op_r_o       = op_r;
    op_r_o.valid = r_valid_q;
  end

  // The payload's own valid bit is replaced by the reset flop
  logic unused_payload_valid;
  assign unused_payload_valid = op_r.valid;

  // Handshake and table checks
  `TCMS_ASSERT(OneOpInDecode_A, !(req_i.valid && cpu_i.valid))
  `TCMS_ASSERT_KNOWN(RequestValidKnown_A, req_i.valid)
  `TCMS_ASSERT_KNOWN(CpuValidKnown_A, cpu_i.valid)
  `TCMS_ASSERT_KNOWN(ApplyKnown_A, apply_i)
  `TCMS_ASSERT(ApplyOkKnown_A, apply_i |-> !$isunknown(apply_ok_o))
  `TCMS_ASSERT(
      CpuKindLegal_A,
      cpu_i.valid |-> cpu_i.kind inside {KIND_READ, KIND_WRITE, KIND_READ_CLEAR, KIND_FILL})
  `TCMS_ASSERT(ApplySpaced_A, apply_i |=> !apply_i)
  `TCMS_ASSERT(StageStableForCopy_A, copy_q |-> $stable(stage_i))
  `TCMS_ASSERT(MoveWindow_A, move_now |-> stall_o ##1 stall_o ##1 stall_o)
  `TCMS_ASSERT(OkOnlyInApply_A, apply_ok_o |-> apply_i)
  `TCMS_ASSERT(CopyFollowsOk_A, apply_ok_o |=> copy_q)
  `TCMS_ASSERT(RegisteredOp_A, op_en |=> op_r_o.valid)
  `TCMS_ASSERT(NoOpNoValid_A, !op_en |=> !op_r_o.valid)
  `TCMS_ASSERT_KNOWN(StallKnown_A, stall_o)
  `TCMS_ASSERT_KNOWN(TableEnableKnown_A, {copy_q, table_q[0].region.enable})

  // Every enabled program holds a legal region, and regions of different widths never meet
  for (genvar k = 0; k < Programs; k++) begin : g_table_check
    logic legal;
    assign legal = (CodeWidth'(table_q[k].region.width) <= CodeWidth'(WIDTH_64)) &&
        (table_span[k] <= size_t'(WordAddrWidth)) && (table_end[k] <= end_t'(Words));
    `TCMS_ASSERT(EnabledLegal_A, table_q[k].region.enable |-> legal)

    for (genvar j = k + 1; j < Programs; j++) begin : g_pair
      logic meet;
      assign meet = table_q[k].region.enable && table_q[j].region.enable &&
          (table_q[k].region.width != table_q[j].region.width) &&
          (end_t'(table_q[k].region.base) < table_end[j]) &&
          (end_t'(table_q[j].region.base) < table_end[k]);
      `TCMS_ASSERT(WidthsApart_A, !meet)
    end
  end

  `TCMS_COVER(RegionMove_C, move_now)
  `TCMS_COVER(ApplyNoMove_C, apply_ok_o && !moves)
  `TCMS_COVER(ApplyRefused_C, apply_i && !apply_ok_o)
  `TCMS_COVER(OverlapRefused_C,
              apply_i && stage_i.region.enable && !stage_reserved && stage_fits && !stage_valid)
  `TCMS_COVER(RequestError_C, req_i.valid && req_error)
  `TCMS_COVER(CopyUnderTraffic_C, copy_q && req_i.valid)

endmodule

// Register action ALUs

module tcms_salu_alu
  import tcms_salu_pkg::*;
(
    input  action_t action_i,
    input  half_t   old_lo_i,
    input  half_t   old_hi_i,
    output half_t   new_lo_o,
    output half_t   new_hi_o,
    output pred_t   pred_o
);

  localparam int unsigned Operands = 7;
  localparam int unsigned AluOps = 11;
  localparam int unsigned Alus = 4;
  localparam int unsigned Conds = 2;

  // Carry-out bit of each operation width: 1, 8, 16 and 32
  localparam int unsigned WidthClasses = 4;
  localparam int unsigned CarryBit[WidthClasses] = '{1, 8, 16, HalfWidth};

  typedef logic [HalfWidth:0] wide_t;
  typedef half_t [Operands-1:0] sources_t;

  typedef enum int unsigned {
    AluLo1 = 0,
    AluLo2 = 1,
    AluHi1 = 2,
    AluHi2 = 3
  } alu_index_e;

  sources_t                    sources;
  half_t                       mask;
  half_t                       sign;
  logic     [WidthClasses-1:0] width_hot;
  logic                        wide;
  cond_t    [       Conds-1:0] cond;
  logic     [       Conds-1:0] outcome;
  alu_t     [        Alus-1:0] alu;
  half_t    [        Alus-1:0] result;
  logic     [        Alus-1:0] take;
  logic                        lo_first;
  logic                        lo_second;
  logic                        lo_keep;
  logic                        hi_first;
  logic                        hi_second;
  logic                        hi_keep;

  // Pick one operand one-hot, zero for the reserved code
  function automatic half_t operand(sources_t from, operand_sel_e sel);
    half_t value;
    value = '0;
    for (int s = 0; s < Operands; s++) begin
      value |= {HalfWidth{sel == operand_sel_e'(s)}} & from[s];
    end
    return value;
  endfunction

  // Collect the operand sources
  assign sources[SEL_LO]   = old_lo_i;
  assign sources[SEL_HI]   = old_hi_i;
  assign sources[SEL_A]    = action_i.a;
  assign sources[SEL_B]    = action_i.b;
  assign sources[SEL_K0]   = action_i.k0;
  assign sources[SEL_K1]   = action_i.k1;
  assign sources[SEL_ZERO] = '0;

  // Decode the operation width
  assign mask = width_mask(action_i.width);
  assign sign = mask & ~(mask >> 1);
  assign wide = action_i.width == WIDTH_64;
  assign width_hot[0] = action_i.width == WIDTH_1;
  assign width_hot[1] = action_i.width == WIDTH_8;
  assign width_hot[2] = action_i.width == WIDTH_16;
  assign width_hot[3] = !(width_hot[0] || width_hot[1] || width_hot[2]);

  // Conditions
  assign cond[0] = action_i.cond0;
  assign cond[1] = action_i.cond1;

  for (genvar c = 0; c < Conds; c++) begin : g_cond
    half_t x;
    half_t y;
    half_t flip;
    logic  equal;
    logic  less;

    assign x = operand(sources, cond[c].sel_a);
    assign y = operand(sources, cond[c].sel_b);

    // Flip the sign bit so a signed compare becomes an unsigned one
    assign flip = (cond[c].cmp == CMP_SLT || cond[c].cmp == CMP_SGE) ? sign : '0;
    assign equal = x == y;
    assign less = (x ^ flip) < (y ^ flip);

    assign outcome[c] = !cond[c].enable
        || (cond[c].cmp == CMP_EQ && equal)
        || (cond[c].cmp == CMP_NE && !equal)
        || ((cond[c].cmp == CMP_ULT || cond[c].cmp == CMP_SLT) && less)
        || ((cond[c].cmp == CMP_UGE || cond[c].cmp == CMP_SGE) && !less);
  end

  // Predicate, one-hot of the two outcomes
  assign pred_o[0]   = !outcome[1] && !outcome[0];
  assign pred_o[1]   = !outcome[1] && outcome[0];
  assign pred_o[2]   = outcome[1] && !outcome[0];
  assign pred_o[3]   = outcome[1] && outcome[0];

  // ALUs
  assign alu[AluLo1] = action_i.lo1;
  assign alu[AluLo2] = action_i.lo2;
  assign alu[AluHi1] = action_i.hi1;
  assign alu[AluHi2] = action_i.hi2;

  for (genvar u = 0; u < Alus; u++) begin : g_alu
    half_t                    x;
    half_t                    y;
    wide_t                    sum;
    wide_t                    difference;
    logic  [WidthClasses-1:0] carry_at;
    logic                     carry;
    logic                     borrow;
    logic  [      AluOps-1:0] op_hot;
    half_t                    saturated;

    assign x = operand(sources, alu[u].sel_a);
    assign y = operand(sources, alu[u].sel_b);

    // Form the sum and difference. The operands are zero-extended, so bit 32 of the
    // difference is the borrow at every width.
    assign sum = {1'b0, x} + {1'b0, y};
    assign difference = {1'b0, x} - {1'b0, y};
    assign borrow = difference[HalfWidth];
    for (genvar w = 0; w < WidthClasses; w++) begin : g_carry
      assign carry_at[w] = sum[CarryBit[w]];
    end
    assign carry = |(width_hot & carry_at);
    assign saturated = sum[HalfWidth-1:0] | {HalfWidth{carry}};

    // Decode the opcode one-hot
    always_comb begin
      for (int k = 0; k < AluOps; k++) begin
        op_hot[k] = alu[u].op == alu_op_e'(k);
      end
    end

    // Merge every opcode's result, zero for reserved opcodes
    always_comb begin
      result[u] = ({HalfWidth{op_hot[ALU_SET]}} & x)
          | ({HalfWidth{op_hot[ALU_ADD]}} & sum[HalfWidth-1:0] & mask)
          | ({HalfWidth{op_hot[ALU_SUB]}} & difference[HalfWidth-1:0] & mask)
          | ({HalfWidth{op_hot[ALU_SADD]}} & saturated & mask)
          | ({HalfWidth{op_hot[ALU_SSUB] && !borrow}} & difference[HalfWidth-1:0])
          | ({HalfWidth{(op_hot[ALU_MIN] && borrow) || (op_hot[ALU_MAX] && !borrow)}} & x)
          | ({HalfWidth{(op_hot[ALU_MIN] && !borrow) || (op_hot[ALU_MAX] && borrow)}} & y)
          | ({HalfWidth{op_hot[ALU_AND]}} & (x & y))
          | ({HalfWidth{op_hot[ALU_OR]}} & (x | y))
          | ({HalfWidth{op_hot[ALU_XOR]}} & (x ^ y))
          | ({HalfWidth{op_hot[ALU_ANDN]}} & (x & ~y));
    end

    // Look up the truth table
    assign take[u] = |(alu[u].truth & pred_o);
  end

  // Select the first true ALU of each half, else keep the old value
  assign lo_first = take[AluLo1];
  assign lo_second = !take[AluLo1] && take[AluLo2];
  assign lo_keep = !take[AluLo1] && !take[AluLo2];
  assign hi_first = wide && take[AluHi1];
  assign hi_second = wide && !take[AluHi1] && take[AluHi2];
  assign hi_keep = wide && !take[AluHi1] && !take[AluHi2];

  assign new_lo_o = ({HalfWidth{lo_first}} & result[AluLo1])
      | ({HalfWidth{lo_second}} & result[AluLo2])
      | ({HalfWidth{lo_keep}} & old_lo_i);

  assign new_hi_o = ({HalfWidth{hi_first}} & result[AluHi1])
      | ({HalfWidth{hi_second}} & result[AluHi2])
      | ({HalfWidth{hi_keep}} & old_hi_i);

  // Leave the output fields to the result select
  logic unused_out;
  assign unused_out = ^action_i.out;

endmodule

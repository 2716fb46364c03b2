// Stateful stage reference actions

package tcms_salu_ref_alu_pkg;

  // Field codes
  localparam bit [2:0] RefWidth1 = 3'd0;
  localparam bit [2:0] RefWidth8 = 3'd1;
  localparam bit [2:0] RefWidth16 = 3'd2;
  localparam bit [2:0] RefWidth32 = 3'd3;
  localparam bit [2:0] RefWidth64 = 3'd4;

  localparam bit [2:0] RefSelLo = 3'd0;
  localparam bit [2:0] RefSelHi = 3'd1;
  localparam bit [2:0] RefSelA = 3'd2;
  localparam bit [2:0] RefSelB = 3'd3;
  localparam bit [2:0] RefSelK0 = 3'd4;
  localparam bit [2:0] RefSelK1 = 3'd5;
  localparam bit [2:0] RefSelZero = 3'd6;
  localparam bit [2:0] RefSelCodes = 3'd7;

  localparam bit [2:0] RefCmpEq = 3'd0;
  localparam bit [2:0] RefCmpNe = 3'd1;
  localparam bit [2:0] RefCmpUlt = 3'd2;
  localparam bit [2:0] RefCmpUge = 3'd3;
  localparam bit [2:0] RefCmpSlt = 3'd4;
  localparam bit [2:0] RefCmpSge = 3'd5;
  localparam bit [2:0] RefCmpCodes = 3'd6;

  localparam bit [3:0] RefOpSet = 4'd0;
  localparam bit [3:0] RefOpAdd = 4'd1;
  localparam bit [3:0] RefOpSub = 4'd2;
  localparam bit [3:0] RefOpSadd = 4'd3;
  localparam bit [3:0] RefOpSsub = 4'd4;
  localparam bit [3:0] RefOpMin = 4'd5;
  localparam bit [3:0] RefOpMax = 4'd6;
  localparam bit [3:0] RefOpAnd = 4'd7;
  localparam bit [3:0] RefOpOr = 4'd8;
  localparam bit [3:0] RefOpXor = 4'd9;
  localparam bit [3:0] RefOpAndn = 4'd10;
  localparam bit [3:0] RefOpCodes = 4'd11;

  localparam bit [2:0] RefOutOldLo = 3'd0;
  localparam bit [2:0] RefOutOldHi = 3'd1;
  localparam bit [2:0] RefOutNewLo = 3'd2;
  localparam bit [2:0] RefOutNewHi = 3'd3;
  localparam bit [2:0] RefOutPred = 3'd4;
  localparam bit [2:0] RefOutCodes = 3'd5;

  // ALU slots in priority order per half
  localparam int unsigned RefLo1 = 0;
  localparam int unsigned RefLo2 = 1;
  localparam int unsigned RefHi1 = 2;
  localparam int unsigned RefHi2 = 3;

  // Register offsets of the staging block
  localparam int unsigned RefStageRegion = 'h080;
  localparam int unsigned RefStageCond = 'h084;
  localparam int unsigned RefStageAluLo1 = 'h088;
  localparam int unsigned RefStageAluLo2 = 'h08C;
  localparam int unsigned RefStageAluHi1 = 'h090;
  localparam int unsigned RefStageAluHi2 = 'h094;
  localparam int unsigned RefStageOut = 'h098;
  localparam int unsigned RefStageK0 = 'h09C;
  localparam int unsigned RefStageK1 = 'h0A0;
  localparam int unsigned RefStageRegs = 9;

  // Program fields
  typedef struct {
    bit       enable;
    bit [2:0] sel_a;
    bit [2:0] sel_b;
    bit [2:0] cmp;
  } ref_cond_t;

  typedef struct {
    bit [3:0] op;
    bit [2:0] sel_a;
    bit [2:0] sel_b;
    bit [3:0] truth;
  } ref_alu_t;

  typedef struct {
    bit        enable;
    bit [2:0]  width;
    bit [4:0]  size_log2;
    bit [15:0] base;
    ref_cond_t cond[2];
    ref_alu_t  alu[4];
    bit [2:0]  out_sel;
    bit [3:0]  out_truth;
    bit [31:0] k0;
    bit [31:0] k1;
  } ref_prog_t;

  // Outcome of one request on one entry
  typedef struct {
    bit [31:0] new_lo;
    bit [31:0] new_hi;
    bit [3:0]  pred;
    bit [31:0] result;
    bit        c0;
    bit        c1;
    bit [31:0] alu_result[4];
    bit        alu_taken[4];
  } ref_outcome_t;

  // Entry width in bits
  function automatic int unsigned ref_entry_bits(bit [2:0] width);
    case (width)
      RefWidth1: return 1;
      RefWidth8: return 8;
      RefWidth16: return 16;
      RefWidth32: return 32;
      default: return 64;
    endcase
  endfunction

  // Operation width v
  function automatic int unsigned ref_op_width(bit [2:0] width);
    return (width == RefWidth64) ? 32 : ref_entry_bits(width);
  endfunction

  // Low v bits set
  function automatic bit [31:0] ref_mask(int unsigned v);
    return (v >= 32) ? 32'hFFFF_FFFF : ((32'd1 << v) - 32'd1);
  endfunction

  function automatic bit [31:0] ref_trunc(bit [31:0] value, int unsigned v);
    return value & ref_mask(v);
  endfunction

  // Largest value and sign bit at width v
  function automatic bit [31:0] ref_max(int unsigned v);
    return ref_mask(v);
  endfunction

  function automatic bit [31:0] ref_sign_bit(int unsigned v);
    return 32'd1 << (v - 1);
  endfunction

  // Operand of a select, truncated to v. The hi half is 0 below width 64.
  function automatic bit [31:0] ref_operand(bit [2:0] sel, bit [2:0] width, bit [31:0] old_lo,
                                            bit [31:0] old_hi, bit [31:0] a, bit [31:0] b,
                                            bit [31:0] k0, bit [31:0] k1);
    int unsigned v = ref_op_width(width);
    bit [31:0] value;
    case (sel)
      RefSelLo: value = old_lo;
      RefSelHi: value = (width == RefWidth64) ? old_hi : 32'd0;
      RefSelA:  value = a;
      RefSelB:  value = b;
      RefSelK0: value = k0;
      RefSelK1: value = k1;
      default:  value = 32'd0;
    endcase
    return ref_trunc(value, v);
  endfunction

  // Signed value of a v-bit field
  function automatic longint ref_signed(bit [31:0] value, int unsigned v);
    longint unsigned raw = longint'(ref_trunc(value, v));
    return ((value & ref_sign_bit(v)) != 0) ? longint'(raw) - (longint'(1) << v) : longint'(raw);
  endfunction

  // Compare at width v
  function automatic bit ref_compare(bit [2:0] cmp, bit [31:0] x, bit [31:0] y, int unsigned v);
    bit [31:0] ux = ref_trunc(x, v);
    bit [31:0] uy = ref_trunc(y, v);
    longint sx = ref_signed(x, v);
    longint sy = ref_signed(y, v);
    case (cmp)
      RefCmpEq:  return ux == uy;
      RefCmpNe:  return ux != uy;
      RefCmpUlt: return ux < uy;
      RefCmpUge: return ux >= uy;
      RefCmpSlt: return sx < sy;
      RefCmpSge: return sx >= sy;
      default:   return 1'b0;
    endcase
  endfunction

  // ALU operation at width v
  function automatic bit [31:0] ref_alu_op(bit [3:0] op, bit [31:0] x, bit [31:0] y,
                                           int unsigned v);
    longint unsigned ux = longint'(ref_trunc(x, v));
    longint unsigned uy = longint'(ref_trunc(y, v));
    longint unsigned top = longint'(ref_max(v));
    longint unsigned value;
    case (op)
      RefOpSet:  value = ux;
      RefOpAdd:  value = ux + uy;
      RefOpSub:  value = ux - uy;
      RefOpSadd: value = (ux + uy > top) ? top : ux + uy;
      RefOpSsub: value = (ux > uy) ? ux - uy : 0;
      RefOpMin:  value = (ux < uy) ? ux : uy;
      RefOpMax:  value = (ux > uy) ? ux : uy;
      RefOpAnd:  value = ux & uy;
      RefOpOr:   value = ux | uy;
      RefOpXor:  value = ux ^ uy;
      RefOpAndn: value = ux & ~uy;
      default:   value = 0;
    endcase
    return ref_trunc(value[31:0], v);
  endfunction

  // Condition outcome; a disabled unit gives true
  function automatic bit ref_condition(ref_cond_t cond, bit [2:0] width, bit [31:0] old_lo,
                                       bit [31:0] old_hi, bit [31:0] a, bit [31:0] b, bit [31:0] k0,
                                       bit [31:0] k1);
    bit [31:0] x;
    bit [31:0] y;
    if (!cond.enable) return 1'b1;
    x = ref_operand(cond.sel_a, width, old_lo, old_hi, a, b, k0, k1);
    y = ref_operand(cond.sel_b, width, old_lo, old_hi, a, b, k0, k1);
    return ref_compare(cond.cmp, x, y, ref_op_width(width));
  endfunction

  // Case number and predicate
  function automatic int unsigned ref_case(bit c0, bit c1);
    return 2 * int'(c1) + int'(c0);
  endfunction

  function automatic bit [3:0] ref_pred(bit c0, bit c1);
    return 4'b0001 << ref_case(c0, c1);
  endfunction

  function automatic bit ref_truth(bit [3:0] truth, bit c0, bit c1);
    return truth[ref_case(c0, c1)];
  endfunction

  // Output value before zero-extension, 0 when the truth table is false
  function automatic bit [31:0] ref_output(bit [2:0] sel, bit [3:0] truth, bit c0, bit c1,
                                           bit [31:0] old_lo, bit [31:0] old_hi, bit [31:0] new_lo,
                                           bit [31:0] new_hi);
    if (!ref_truth(truth, c0, c1)) return 32'd0;
    case (sel)
      RefOutOldLo: return old_lo;
      RefOutOldHi: return old_hi;
      RefOutNewLo: return new_lo;
      RefOutNewHi: return new_hi;
      RefOutPred: return {28'd0, ref_pred(c0, c1)};
      default: return 32'd0;
    endcase
  endfunction

  // One request on one entry. Old halves come as read from the entry (hi is
  // ignored below width 64); operands and constants come untruncated.
  function automatic ref_outcome_t ref_execute(ref_prog_t prog, bit [31:0] old_lo,
                                               bit [31:0] old_hi, bit [31:0] a, bit [31:0] b);
    ref_outcome_t outcome;
    int unsigned v = ref_op_width(prog.width);
    bit [31:0] lo = ref_trunc(old_lo, v);
    bit [31:0] hi = (prog.width == RefWidth64) ? old_hi : 32'd0;
    bit [31:0] x;
    bit [31:0] y;

    // Conditions and predicate
    outcome.c0   = ref_condition(prog.cond[0], prog.width, lo, hi, a, b, prog.k0, prog.k1);
    outcome.c1   = ref_condition(prog.cond[1], prog.width, lo, hi, a, b, prog.k0, prog.k1);
    outcome.pred = ref_pred(outcome.c0, outcome.c1);

    // Four ALUs on the same old values
    for (int unsigned slot = 0; slot < 4; slot++) begin
      x = ref_operand(prog.alu[slot].sel_a, prog.width, lo, hi, a, b, prog.k0, prog.k1);
      y = ref_operand(prog.alu[slot].sel_b, prog.width, lo, hi, a, b, prog.k0, prog.k1);
      outcome.alu_result[slot] = ref_alu_op(prog.alu[slot].op, x, y, v);
      outcome.alu_taken[slot] = ref_truth(prog.alu[slot].truth, outcome.c0, outcome.c1);
    end

    // First ALU whose truth table holds, per half
    if (outcome.alu_taken[RefLo1]) outcome.new_lo = outcome.alu_result[RefLo1];
    else if (outcome.alu_taken[RefLo2]) outcome.new_lo = outcome.alu_result[RefLo2];
    else outcome.new_lo = lo;

    if (prog.width != RefWidth64) outcome.new_hi = 32'd0;
    else if (outcome.alu_taken[RefHi1]) outcome.new_hi = outcome.alu_result[RefHi1];
    else if (outcome.alu_taken[RefHi2]) outcome.new_hi = outcome.alu_result[RefHi2];
    else outcome.new_hi = hi;

    // Output
    outcome.result = ref_output(prog.out_sel, prog.out_truth, outcome.c0, outcome.c1, lo, hi,
                                outcome.new_lo, outcome.new_hi);
    return outcome;
  endfunction

  // Outcome of a request that makes no access
  function automatic ref_outcome_t ref_error_outcome();
    ref_outcome_t outcome;
    outcome.new_lo = 32'd0;
    outcome.new_hi = 32'd0;
    outcome.pred = 4'd0;
    outcome.result = 32'd0;
    outcome.c0 = 1'b0;
    outcome.c1 = 1'b0;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      outcome.alu_result[slot] = 32'd0;
      outcome.alu_taken[slot]  = 1'b0;
    end
    return outcome;
  endfunction

  // Region geometry
  function automatic int unsigned ref_entries_log2(bit [2:0] width);
    case (width)
      RefWidth1: return 6;
      RefWidth8: return 3;
      RefWidth16: return 2;
      RefWidth32: return 1;
      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned ref_region_words(ref_prog_t prog);
    int unsigned shift = ref_entries_log2(prog.width);
    int unsigned size = int'(prog.size_log2);
    return (size > shift) ? (longint'(1) << (size - shift)) : 1;
  endfunction

  function automatic bit ref_in_region(ref_prog_t prog, longint unsigned index);
    return index < (longint'(1) << prog.size_log2);
  endfunction

  // Word and lowest bit of entry index
  function automatic longint unsigned ref_entry_word(ref_prog_t prog, longint unsigned index);
    return longint'(prog.base) + (index >> ref_entries_log2(prog.width));
  endfunction

  function automatic int unsigned ref_entry_offset(ref_prog_t prog, longint unsigned index);
    int unsigned shift = ref_entries_log2(prog.width);
    longint unsigned field = index & ((longint'(1) << shift) - 1);
    return int'(field) * ref_entry_bits(prog.width);
  endfunction

  // Halves of an entry as found in its word
  function automatic void ref_get_entry(ref_prog_t prog, bit [63:0] word, int unsigned offset,
                                        output bit [31:0] lo, output bit [31:0] hi);
    bit [63:0] shifted = word >> offset;
    if (prog.width == RefWidth64) begin
      lo = word[31:0];
      hi = word[63:32];
    end else begin
      lo = ref_trunc(shifted[31:0], ref_entry_bits(prog.width));
      hi = 32'd0;
    end
  endfunction

  // Word after the entry takes its new halves
  function automatic bit [63:0] ref_put_entry(ref_prog_t prog, bit [63:0] word, int unsigned offset,
                                              bit [31:0] lo, bit [31:0] hi);
    bit [63:0] mask;
    bit [63:0] value;
    if (prog.width == RefWidth64) return {hi, lo};
    mask  = 64'(ref_mask(ref_entry_bits(prog.width))) << offset;
    value = 64'(ref_trunc(lo, ref_entry_bits(prog.width))) << offset;
    return (word & ~mask) | value;
  endfunction

  // Staging register words
  function automatic bit [31:0] ref_region_reg(ref_prog_t prog);
    return {7'd0, prog.base, prog.size_log2, prog.width, prog.enable};
  endfunction

  function automatic bit [9:0] ref_cond_bits(ref_cond_t cond);
    return {cond.cmp, cond.sel_b, cond.sel_a, cond.enable};
  endfunction

  function automatic bit [31:0] ref_cond_reg(ref_prog_t prog);
    return {6'd0, ref_cond_bits(prog.cond[1]), 6'd0, ref_cond_bits(prog.cond[0])};
  endfunction

  function automatic bit [31:0] ref_alu_reg(ref_alu_t alu);
    return {18'd0, alu.truth, alu.sel_b, alu.sel_a, alu.op};
  endfunction

  function automatic bit [31:0] ref_out_reg(ref_prog_t prog);
    return {25'd0, prog.out_truth, prog.out_sel};
  endfunction

  // Register word at one staging offset, 0x080 to 0x0A0
  function automatic bit [31:0] ref_stage_reg(ref_prog_t prog, int unsigned offset);
    case (offset)
      RefStageRegion: return ref_region_reg(prog);
      RefStageCond: return ref_cond_reg(prog);
      RefStageAluLo1: return ref_alu_reg(prog.alu[RefLo1]);
      RefStageAluLo2: return ref_alu_reg(prog.alu[RefLo2]);
      RefStageAluHi1: return ref_alu_reg(prog.alu[RefHi1]);
      RefStageAluHi2: return ref_alu_reg(prog.alu[RefHi2]);
      RefStageOut: return ref_out_reg(prog);
      RefStageK0: return prog.k0;
      RefStageK1: return prog.k1;
      default: return 32'd0;
    endcase
  endfunction

  function automatic ref_cond_t ref_cond_from_bits(bit [9:0] bits);
    ref_cond_t cond;
    cond.enable = bits[0];
    cond.sel_a = bits[3:1];
    cond.sel_b = bits[6:4];
    cond.cmp = bits[9:7];
    return cond;
  endfunction

  function automatic ref_alu_t ref_alu_from_reg(bit [31:0] value);
    ref_alu_t alu;
    alu.op = value[3:0];
    alu.sel_a = value[6:4];
    alu.sel_b = value[9:7];
    alu.truth = value[13:10];
    return alu;
  endfunction

  // Program from the nine staging words, in offset order
  function automatic ref_prog_t ref_prog_from_regs(
      bit [31:0] region, bit [31:0] cond, bit [31:0] lo1, bit [31:0] lo2, bit [31:0] hi1,
      bit [31:0] hi2, bit [31:0] out, bit [31:0] k0, bit [31:0] k1);
    ref_prog_t prog;
    prog.enable = region[0];
    prog.width = region[3:1];
    prog.size_log2 = region[8:4];
    prog.base = region[24:9];
    prog.cond[0] = ref_cond_from_bits(cond[9:0]);
    prog.cond[1] = ref_cond_from_bits(cond[25:16]);
    prog.alu[RefLo1] = ref_alu_from_reg(lo1);
    prog.alu[RefLo2] = ref_alu_from_reg(lo2);
    prog.alu[RefHi1] = ref_alu_from_reg(hi1);
    prog.alu[RefHi2] = ref_alu_from_reg(hi2);
    prog.out_sel = out[2:0];
    prog.out_truth = out[6:3];
    prog.k0 = k0;
    prog.k1 = k1;
    return prog;
  endfunction

  // Program with every field 0, as after reset
  function automatic ref_prog_t ref_prog_reset();
    return ref_prog_from_regs('0, '0, '0, '0, '0, '0, '0, '0, '0);
  endfunction

  // Codes and sizes legal for an enabled program, leaving out the checks that
  // need the array or the other programs (region end and overlap)
  function automatic bit ref_prog_codes_legal(ref_prog_t prog, int unsigned index_width);
    if (prog.width > RefWidth64) return 1'b0;
    if (int'(prog.size_log2) > index_width) return 1'b0;
    for (int unsigned unit = 0; unit < 2; unit++) begin
      if (prog.cond[unit].sel_a >= RefSelCodes) return 1'b0;
      if (prog.cond[unit].sel_b >= RefSelCodes) return 1'b0;
      if (prog.cond[unit].cmp >= RefCmpCodes) return 1'b0;
    end
    for (int unsigned slot = 0; slot < 4; slot++) begin
      if (prog.alu[slot].op >= RefOpCodes) return 1'b0;
      if (prog.alu[slot].sel_a >= RefSelCodes) return 1'b0;
      if (prog.alu[slot].sel_b >= RefSelCodes) return 1'b0;
    end
    return prog.out_sel < RefOutCodes;
  endfunction

  // Random program with legal codes; the caller sets the region
  function automatic ref_prog_t ref_random_action();
    ref_prog_t prog = ref_prog_reset();
    prog.enable = 1'b1;
    prog.width  = 3'($urandom_range(RefWidth64, RefWidth1));
    for (int unsigned unit = 0; unit < 2; unit++) begin
      prog.cond[unit].enable = 1'($urandom_range(1));
      prog.cond[unit].sel_a = 3'($urandom_range(RefSelCodes - 1));
      prog.cond[unit].sel_b = 3'($urandom_range(RefSelCodes - 1));
      prog.cond[unit].cmp = 3'($urandom_range(RefCmpCodes - 1));
    end
    for (int unsigned slot = 0; slot < 4; slot++) begin
      prog.alu[slot].op = 4'($urandom_range(RefOpCodes - 1));
      prog.alu[slot].sel_a = 3'($urandom_range(RefSelCodes - 1));
      prog.alu[slot].sel_b = 3'($urandom_range(RefSelCodes - 1));
      prog.alu[slot].truth = 4'($urandom_range(15));
    end
    prog.out_sel = 3'($urandom_range(RefOutCodes - 1));
    prog.out_truth = 4'($urandom_range(15));
    prog.k0 = $urandom();
    prog.k1 = $urandom();
    return prog;
  endfunction

  // One-line summary for messages
  function automatic string ref_prog_string(ref_prog_t prog);
    return $sformatf(
        "en=%0d w=%0d n=%0d base=%0d c0={%0d %0d %0d %0d} c1={%0d %0d %0d %0d} lo1={%0d %0d %0d %b} lo2={%0d %0d %0d %b} hi1={%0d %0d %0d %b} hi2={%0d %0d %0d %b} out={%0d %b} k0=%h k1=%h",
        prog.enable,
        ref_entry_bits(
            prog.width
        ),
        prog.size_log2,
        prog.base,
        prog.cond[0].enable,
        prog.cond[0].sel_a,
        prog.cond[0].sel_b,
        prog.cond[0].cmp,
        prog.cond[1].enable,
        prog.cond[1].sel_a,
        prog.cond[1].sel_b,
        prog.cond[1].cmp,
        prog.alu[0].op,
        prog.alu[0].sel_a,
        prog.alu[0].sel_b,
        prog.alu[0].truth,
        prog.alu[1].op,
        prog.alu[1].sel_a,
        prog.alu[1].sel_b,
        prog.alu[1].truth,
        prog.alu[2].op,
        prog.alu[2].sel_a,
        prog.alu[2].sel_b,
        prog.alu[2].truth,
        prog.alu[3].op,
        prog.alu[3].sel_a,
        prog.alu[3].sel_b,
        prog.alu[3].truth,
        prog.out_sel,
        prog.out_truth,
        prog.k0,
        prog.k1
    );
  endfunction

endpackage

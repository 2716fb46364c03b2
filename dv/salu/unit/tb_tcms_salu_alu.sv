// Execute datapath unit test

module tb_tcms_salu_alu;
  import tcms_salu_pkg::*;
  import tcms_salu_ref_alu_pkg::*;

  localparam int unsigned DefaultRandomChecks = 1000000;
  localparam int unsigned DefaultResultChecks = 100000;
  localparam int unsigned ReportLimit = 20;

  // ALU ports
  action_t     action;
  half_t       alu_old_lo;
  half_t       alu_old_hi;
  half_t       alu_new_lo;
  half_t       alu_new_hi;
  pred_t       alu_pred;

  // Result ports
  out_t        out;
  half_t       res_old_lo;
  half_t       res_old_hi;
  half_t       res_new_lo;
  half_t       res_new_hi;
  pred_t       res_pred;
  half_t       result;

  int unsigned checks;
  int unsigned mismatches;
  int unsigned group_checks;
  int unsigned group_mismatches;
  string       group;

  tcms_salu_alu u_alu (
      .action_i(action),
      .old_lo_i(alu_old_lo),
      .old_hi_i(alu_old_hi),
      .new_lo_o(alu_new_lo),
      .new_hi_o(alu_new_hi),
      .pred_o  (alu_pred)
  );

  tcms_salu_result u_result (
      .out_i   (out),
      .old_lo_i(res_old_lo),
      .old_hi_i(res_old_hi),
      .new_lo_i(res_new_lo),
      .new_hi_i(res_new_hi),
      .pred_i  (res_pred),
      .result_o(result)
  );

  // Record conversion
  function automatic cond_t to_cond(ref_cond_t cond);
    cond_t value;
    value.enable = cond.enable;
    value.sel_a  = operand_sel_e'(cond.sel_a);
    value.sel_b  = operand_sel_e'(cond.sel_b);
    value.cmp    = cmp_e'(cond.cmp);
    return value;
  endfunction

  function automatic alu_t to_alu(ref_alu_t alu);
    alu_t value;
    value.op    = alu_op_e'(alu.op);
    value.sel_a = operand_sel_e'(alu.sel_a);
    value.sel_b = operand_sel_e'(alu.sel_b);
    value.truth = alu.truth;
    return value;
  endfunction

  // Action as decode hands it over: constants and operands truncated to v
  function automatic action_t to_action(ref_prog_t prog, bit [31:0] a, bit [31:0] b);
    action_t     value;
    int unsigned v = ref_op_width(prog.width);
    value.width = width_e'(prog.width);
    value.cond0 = to_cond(prog.cond[0]);
    value.cond1 = to_cond(prog.cond[1]);
    value.lo1 = to_alu(prog.alu[RefLo1]);
    value.lo2 = to_alu(prog.alu[RefLo2]);
    value.hi1 = to_alu(prog.alu[RefHi1]);
    value.hi2 = to_alu(prog.alu[RefHi2]);
    value.out.sel = out_sel_e'(prog.out_sel);
    value.out.truth = prog.out_truth;
    value.k0 = ref_trunc(prog.k0, v);
    value.k1 = ref_trunc(prog.k1, v);
    value.a = ref_trunc(a, v);
    value.b = ref_trunc(b, v);
    return value;
  endfunction

  // Group bookkeeping
  task automatic start_group(string name);
    group = name;
    group_checks = 0;
    group_mismatches = 0;
    $display("group %s: running", name);
  endtask

  task automatic end_group();
    $display("group %s: %0d checks, %0d mismatches", group, group_checks, group_mismatches);
  endtask

  task automatic note_mismatch(string text);
    mismatches++;
    group_mismatches++;
    if (mismatches <= ReportLimit) $display("MISMATCH [%s] %s", group, text);
  endtask

  // Drive one request through both modules and compare with the model
  task automatic check(ref_prog_t prog, bit [31:0] lo, bit [31:0] hi, bit [31:0] a, bit [31:0] b);
    int unsigned         v = ref_op_width(prog.width);
    bit           [31:0] old_lo = ref_trunc(lo, v);
    bit           [31:0] old_hi = (prog.width == RefWidth64) ? hi : 32'd0;
    ref_outcome_t        expected = ref_execute(prog, old_lo, old_hi, a, b);
    string               detail;

    action = to_action(prog, a, b);
    alu_old_lo = old_lo;
    alu_old_hi = old_hi;
    out.sel = out_sel_e'(prog.out_sel);
    out.truth = prog.out_truth;
    res_old_lo = old_lo;
    res_old_hi = old_hi;
    res_new_lo = expected.new_lo;
    res_new_hi = expected.new_hi;
    res_pred = expected.pred;
    #1;

    checks++;
    group_checks++;
    if (alu_new_lo !== expected.new_lo || alu_new_hi !== expected.new_hi ||
        alu_pred !== expected.pred || result !== expected.result) begin
      detail = $sformatf(
          "%s | lo=%h hi=%h a=%h b=%h | expected new_lo=%h new_hi=%h pred=%b result=%h (c0=%0d c1=%0d alu=%h/%h/%h/%h taken=%0d%0d%0d%0d) | seen new_lo=%h new_hi=%h pred=%b result=%h",
          ref_prog_string(
              prog
          ),
          old_lo,
          old_hi,
          ref_trunc(
              a, v
          ),
          ref_trunc(
              b, v
          ),
          expected.new_lo,
          expected.new_hi,
          expected.pred,
          expected.result,
          expected.c0,
          expected.c1,
          expected.alu_result[0],
          expected.alu_result[1],
          expected.alu_result[2],
          expected.alu_result[3],
          expected.alu_taken[0],
          expected.alu_taken[1],
          expected.alu_taken[2],
          expected.alu_taken[3],
          alu_new_lo,
          alu_new_hi,
          alu_pred,
          result
      );
      note_mismatch(detail);
    end
  endtask

  // Drive the result module alone
  task automatic check_result(bit [2:0] sel, bit [3:0] truth, bit c0, bit c1, bit [31:0] old_lo,
                              bit [31:0] old_hi, bit [31:0] new_lo, bit [31:0] new_hi);
    bit [31:0] expected = ref_output(sel, truth, c0, c1, old_lo, old_hi, new_lo, new_hi);
    out.sel = out_sel_e'(sel);
    out.truth = truth;
    res_old_lo = old_lo;
    res_old_hi = old_hi;
    res_new_lo = new_lo;
    res_new_hi = new_hi;
    res_pred = ref_pred(c0, c1);
    #1;
    checks++;
    group_checks++;
    if (result !== expected) begin
      note_mismatch($sformatf(
                    "result sel=%0d truth=%b pred=%b old=%h/%h new=%h/%h expected %h seen %h",
                    sel,
                    truth,
                    ref_pred(
                        c0, c1
                    ),
                    old_lo,
                    old_hi,
                    new_lo,
                    new_hi,
                    expected,
                    result
                    ));
    end
  endtask

  // Model checks against values worked out by hand
  task automatic expect_value(string what, bit [31:0] seen, bit [31:0] expected);
    checks++;
    group_checks++;
    if (seen !== expected) begin
      note_mismatch($sformatf("model %s: expected %h, got %h", what, expected, seen));
    end
  endtask

  task automatic check_model();
    ref_prog_t    prog;
    ref_outcome_t outcome;
    bit    [31:0] lo;
    bit    [31:0] hi;

    start_group("model");

    // Opcodes
    expect_value("SADD 8", ref_alu_op(RefOpSadd, 200, 100, 8), 255);
    expect_value("SADD 8 fits", ref_alu_op(RefOpSadd, 200, 55, 8), 255);
    expect_value("SADD 8 below", ref_alu_op(RefOpSadd, 200, 54, 8), 254);
    expect_value("SADD 32", ref_alu_op(RefOpSadd, 32'hFFFF_FFF0, 32'h20, 32), 32'hFFFF_FFFF);
    expect_value("ADD 8", ref_alu_op(RefOpAdd, 200, 100, 8), 44);
    expect_value("ADD 1", ref_alu_op(RefOpAdd, 1, 1, 1), 0);
    expect_value("SUB 8", ref_alu_op(RefOpSub, 3, 5, 8), 254);
    expect_value("SUB 16", ref_alu_op(RefOpSub, 0, 1, 16), 16'hFFFF);
    expect_value("SSUB low", ref_alu_op(RefOpSsub, 3, 5, 32), 0);
    expect_value("SSUB equal", ref_alu_op(RefOpSsub, 5, 5, 32), 0);
    expect_value("SSUB high", ref_alu_op(RefOpSsub, 5, 3, 32), 2);
    expect_value("MIN", ref_alu_op(RefOpMin, 32'h8000_0000, 7, 32), 7);
    expect_value("MAX", ref_alu_op(RefOpMax, 32'h8000_0000, 7, 32), 32'h8000_0000);
    expect_value("AND", ref_alu_op(RefOpAnd, 'hF0, 'h3C, 8), 'h30);
    expect_value("OR", ref_alu_op(RefOpOr, 'hF0, 'h3C, 8), 'hFC);
    expect_value("XOR", ref_alu_op(RefOpXor, 'hF0, 'h3C, 8), 'hCC);
    expect_value("ANDN", ref_alu_op(RefOpAndn, 'hF0, 'h3C, 8), 'hC0);
    expect_value("SET", ref_alu_op(RefOpSet, 'h1234, 'h3C, 16), 'h1234);
    expect_value("SET truncates", ref_alu_op(RefOpSet, 'h1_1234, 0, 16), 'h1234);

    // Compares, with 1 read as -1 at v = 1
    expect_value("SLT 1", 32'(ref_compare(RefCmpSlt, 1, 0, 1)), 1);
    expect_value("ULT 1", 32'(ref_compare(RefCmpUlt, 1, 0, 1)), 0);
    expect_value("SGE 1", 32'(ref_compare(RefCmpSge, 0, 1, 1)), 1);
    expect_value("SLT 8", 32'(ref_compare(RefCmpSlt, 'h80, 'h7F, 8)), 1);
    expect_value("UGE 8", 32'(ref_compare(RefCmpUge, 'h80, 'h7F, 8)), 1);
    expect_value("SGE 32", 32'(ref_compare(RefCmpSge, 32'h8000_0000, 0, 32)), 0);
    expect_value("SLT 16 equal", 32'(ref_compare(RefCmpSlt, 'hFFFF, 'hFFFF, 16)), 0);
    expect_value("EQ", 32'(ref_compare(RefCmpEq, 9, 9, 8)), 1);
    expect_value("NE", 32'(ref_compare(RefCmpNe, 9, 9, 8)), 0);

    // Predicate and truth tables
    expect_value("pred 00", 32'(ref_pred(0, 0)), 'b0001);
    expect_value("pred c0", 32'(ref_pred(1, 0)), 'b0010);
    expect_value("pred c1", 32'(ref_pred(0, 1)), 'b0100);
    expect_value("pred 11", 32'(ref_pred(1, 1)), 'b1000);
    expect_value("truth 1010 c0", 32'(ref_truth(4'b1010, 1, 0)), 1);
    expect_value("truth 1010 both", 32'(ref_truth(4'b1010, 1, 1)), 1);
    expect_value("truth 1010 c1", 32'(ref_truth(4'b1010, 0, 1)), 0);
    expect_value("truth 1100 c1", 32'(ref_truth(4'b1100, 0, 1)), 1);
    expect_value("truth 1100 c0", 32'(ref_truth(4'b1100, 1, 0)), 0);

    // Entry location
    prog = ref_prog_reset();
    prog.width = RefWidth8;
    prog.base = 100;
    prog.size_log2 = 5;
    expect_value("word w8", 32'(ref_entry_word(prog, 13)), 101);
    expect_value("offset w8", ref_entry_offset(prog, 13), 40);
    expect_value("words w8", 32'(ref_region_words(prog)), 4);
    expect_value("in region", 32'(ref_in_region(prog, 31)), 1);
    expect_value("out of region", 32'(ref_in_region(prog, 32)), 0);
    prog.width = RefWidth1;
    prog.size_log2 = 3;
    expect_value("word w1", 32'(ref_entry_word(prog, 64)), 101);
    expect_value("words w1 small", 32'(ref_region_words(prog)), 1);
    prog.width = RefWidth64;
    expect_value("word w64", 32'(ref_entry_word(prog, 5)), 105);
    expect_value("offset w64", ref_entry_offset(prog, 5), 0);
    prog.width = RefWidth16;
    expect_value("put w16", ref_put_entry(prog, 64'h1111_2222_3333_4444, 32, 'hABCDE, 7) >> 32,
                 32'h1111_BCDE);
    expect_value("put w16 rest", ref_put_entry(prog, 64'h1111_2222_3333_4444, 32, 'hABCDE, 7),
                 32'h3333_4444);
    ref_get_entry(prog, 64'h1111_2222_3333_4444, 16, lo, hi);
    expect_value("get w16", lo, 32'h3333);
    expect_value("get w16 hi", hi, 0);

    // A flowlet-style action: a disabled unit gives true, priority picks LO1
    prog = ref_prog_reset();
    prog.width = RefWidth32;
    prog.cond[0] = '{enable: 1, sel_a: RefSelA, sel_b: RefSelLo, cmp: RefCmpUge};
    prog.alu[RefLo1] = '{op: RefOpSet, sel_a: RefSelA, sel_b: RefSelZero, truth: 4'b1010};
    prog.alu[RefLo2] = '{op: RefOpAdd, sel_a: RefSelLo, sel_b: RefSelK0, truth: 4'b1111};
    prog.out_sel = RefOutOldLo;
    prog.out_truth = 4'b0101;
    prog.k0 = 1;
    outcome = ref_execute(prog, 10, 0, 20, 0);
    expect_value("flow new lo", outcome.new_lo, 20);
    expect_value("flow pred", 32'(outcome.pred), 'b1000);
    expect_value("flow result", outcome.result, 0);
    outcome = ref_execute(prog, 30, 0, 20, 0);
    expect_value("flow new lo 2", outcome.new_lo, 31);
    expect_value("flow pred 2", 32'(outcome.pred), 'b0100);
    expect_value("flow result 2", outcome.result, 30);
    end_group();
  endtask

  // Corner values at width v: 0, 1, 2, the maximum and the sign boundaries
  function automatic void corner_values(int unsigned v, ref bit [31:0] values[$]);
    bit [31:0] candidates[8];
    bit        seen;
    candidates = '{
        0,
        1,
        2,
        ref_max(v),
        ref_max(v) - 1,
        ref_sign_bit(v),
        ref_sign_bit(v) - 1,
        ref_sign_bit(v) + 1
    };
    values.delete();
    foreach (candidates[i]) begin
      bit [31:0] value = ref_trunc(candidates[i], v);
      seen = 1'b0;
      foreach (values[j]) if (values[j] == value) seen = 1'b1;
      if (!seen) values.push_back(value);
    end
  endfunction

  // Program that does nothing and returns new lo
  function automatic ref_prog_t quiet_prog(bit [2:0] width);
    ref_prog_t prog = ref_prog_reset();
    prog.enable = 1'b1;
    prog.width  = width;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      prog.alu[slot] = '{op: RefOpAdd, sel_a: RefSelLo, sel_b: RefSelK1, truth: 4'b0000};
    end
    prog.out_sel = RefOutNewLo;
    prog.out_truth = 4'b1111;
    prog.k0 = $urandom();
    prog.k1 = $urandom();
    return prog;
  endfunction

  // Sweep every opcode and width over corner pairs, through every ALU slot
  task automatic sweep_opcodes();
    bit [31:0] values[$];
    ref_prog_t prog;
    int unsigned turn = 0;

    start_group("opcodes");
    for (int width = 0; width <= 4; width++) begin
      corner_values(ref_op_width(3'(width)), values);
      for (int op = 0; op < int'(RefOpCodes); op++) begin
        foreach (values[i]) begin
          foreach (values[j]) begin
            int unsigned lo_slot = turn % 2;
            prog = quiet_prog(3'(width));

            // Lo half takes A op B from LO1 or LO2
            prog.alu[lo_slot] = '{op: 4'(op), sel_a: RefSelA, sel_b: RefSelB, truth: 4'b1111};
            if (lo_slot == 1) prog.alu[RefLo1].truth = 4'b0000;

            // Hi half takes K0 op K1 from the other slot, on mirrored pairs
            prog.alu[RefHi1+1-lo_slot] = '{
                op: 4'(op),
                sel_a: RefSelK0,
                sel_b: RefSelK1,
                truth: 4'b1111
            };
            prog.k0 = values[values.size()-1-i];
            prog.k1 = values[values.size()-1-j];
            prog.out_sel = (turn % 3 == 0) ? RefOutNewHi : RefOutNewLo;
            check(prog, $urandom(), $urandom(), values[i], values[j]);

            // Operands from the entry itself
            prog.alu[lo_slot].sel_a = RefSelLo;
            prog.alu[RefHi1+1-lo_slot].sel_a = RefSelHi;
            prog.alu[RefHi1+1-lo_slot].sel_b = RefSelLo;
            check(prog, values[i], values[values.size()-1-j], $urandom(), values[j]);
            turn++;
          end
        end
      end
    end
    end_group();
  endtask

  // Put a value where a select will read it; false when the select cannot carry it
  function automatic bit place(bit [2:0] sel, bit [2:0] width, bit [31:0] value, ref bit [31:0] lo,
                               ref bit [31:0] hi, ref bit [31:0] a, ref bit [31:0] b,
                               ref ref_prog_t prog);
    case (sel)
      RefSelLo: lo = value;
      RefSelHi: begin
        if (width != RefWidth64) return 1'b0;
        hi = value;
      end
      RefSelA:  a = value;
      RefSelB:  b = value;
      RefSelK0: prog.k0 = value;
      RefSelK1: prog.k1 = value;
      default:  return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Sweep every compare of both units over corner pairs and operand sources
  task automatic sweep_compares();
    bit [31:0] values[$];
    bit [2:0] sources[5][2];
    ref_prog_t prog;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] a;
    bit [31:0] b;
    int unsigned turn = 0;

    sources = '{
        '{RefSelA, RefSelB},
        '{RefSelLo, RefSelK0},
        '{RefSelK1, RefSelA},
        '{RefSelB, RefSelLo},
        '{RefSelHi, RefSelK1}
    };
    start_group("compares");
    for (int width = 0; width <= 4; width++) begin
      corner_values(ref_op_width(3'(width)), values);
      for (int cmp = 0; cmp < int'(RefCmpCodes); cmp++) begin
        for (int unit = 0; unit < 2; unit++) begin
          foreach (values[i]) begin
            foreach (values[j]) begin
              int unsigned pick = turn % 5;
              if (pick == 4 && width != RefWidth64) pick = 0;
              prog = quiet_prog(3'(width));
              lo = $urandom();
              hi = $urandom();
              a = $urandom();
              b = $urandom();
              prog.cond[unit] = '{
                  enable: 1'b1,
                  sel_a: sources[pick][0],
                  sel_b: sources[pick][1],
                  cmp: 3'(cmp)
              };
              void'(place(sources[pick][0], 3'(width), values[i], lo, hi, a, b, prog));
              void'(place(sources[pick][1], 3'(width), values[j], lo, hi, a, b, prog));

              // The other unit: disabled, or enabled with a fixed outcome
              case (turn % 3)
                0: prog.cond[1-unit].enable = 1'b0;
                1:
                prog.cond[1-unit] = '{
                    enable: 1'b1,
                    sel_a: RefSelZero,
                    sel_b: RefSelZero,
                    cmp: RefCmpEq
                };
                default:
                prog.cond[1-unit] = '{
                    enable: 1'b1,
                    sel_a: RefSelZero,
                    sel_b: RefSelZero,
                    cmp: RefCmpUlt
                };
              endcase
              prog.out_sel   = RefOutPred;
              prog.out_truth = 4'($urandom());
              check(prog, lo, hi, a, b);
              turn++;
            end
          end
        end
      end
    end
    end_group();
  endtask

  // Sweep every operand select of every ALU and condition unit
  task automatic sweep_selects();
    ref_prog_t prog;
    bit [31:0] lo;
    bit [31:0] hi;
    bit [31:0] a;
    bit [31:0] b;

    start_group("selects");
    for (int width = 0; width <= 4; width++) begin
      for (int round = 0; round < 4; round++) begin
        for (int slot = 0; slot < 4; slot++) begin
          for (int sel_a = 0; sel_a < int'(RefSelCodes); sel_a++) begin
            for (int sel_b = 0; sel_b < int'(RefSelCodes); sel_b++) begin
              for (int op = 0; op < 3; op++) begin
                prog = quiet_prog(3'(width));
                lo = $urandom();
                hi = $urandom();
                a = $urandom();
                b = $urandom();

                // SET shows x, OR from zero shows y, SUB shows both
                case (op)
                  0: prog.alu[slot] = '{RefOpSet, 3'(sel_a), 3'(sel_b), 4'b1111};
                  1: prog.alu[slot] = '{RefOpOr, RefSelZero, 3'(sel_b), 4'b1111};
                  default: prog.alu[slot] = '{RefOpSub, 3'(sel_a), 3'(sel_b), 4'b1111};
                endcase
                prog.out_sel = (slot < 2) ? RefOutNewLo : RefOutNewHi;
                check(prog, lo, hi, a, b);
              end
            end
          end
        end

        // Condition units read the same selects
        for (int unit = 0; unit < 2; unit++) begin
          for (int sel_a = 0; sel_a < int'(RefSelCodes); sel_a++) begin
            for (int sel_b = 0; sel_b < int'(RefSelCodes); sel_b++) begin
              for (int cmp = 0; cmp < int'(RefCmpCodes); cmp++) begin
                prog = quiet_prog(3'(width));
                prog.cond[unit] = '{1'b1, 3'(sel_a), 3'(sel_b), 3'(cmp)};
                prog.out_sel = RefOutPred;
                check(prog, $urandom(), $urandom(), $urandom(), $urandom());
              end
            end
          end
        end
      end
    end
    end_group();
  endtask

  // Force a condition outcome: 0 disabled, 1 enabled true, 2 enabled false
  function automatic ref_cond_t forced_cond(int unsigned mode);
    case (mode)
      0: return '{1'b0, 3'($urandom_range(6)), 3'($urandom_range(6)), 3'($urandom_range(5))};
      1: return '{1'b1, RefSelZero, RefSelZero, RefCmpEq};
      default: return '{1'b1, RefSelZero, RefSelZero, RefCmpNe};
    endcase
  endfunction

  // Truth tables of all four ALUs and the output, with their priority
  task automatic sweep_truth();
    bit [2:0] widths[3];
    ref_prog_t prog;

    widths = '{RefWidth64, RefWidth8, RefWidth1};
    start_group("truth");
    foreach (widths[w]) begin
      for (int mode0 = 0; mode0 < 3; mode0++) begin
        for (int mode1 = 0; mode1 < 3; mode1++) begin
          for (int first = 0; first < 16; first++) begin
            for (int second = 0; second < 16; second++) begin
              prog = quiet_prog(widths[w]);
              prog.cond[0] = forced_cond(mode0);
              prog.cond[1] = forced_cond(mode1);
              prog.alu[RefLo1] = '{RefOpAdd, RefSelLo, RefSelA, 4'(first)};
              prog.alu[RefLo2] = '{RefOpXor, RefSelLo, RefSelB, 4'(second)};
              prog.alu[RefHi1] = '{RefOpSub, RefSelHi, RefSelK0, 4'(second)};
              prog.alu[RefHi2] = '{RefOpSet, RefSelK1, RefSelA, 4'(first)};
              prog.out_sel = 3'((first + second) % 5);
              prog.out_truth = 4'(first ^ second);
              check(prog, $urandom(), $urandom(), $urandom(), $urandom());
            end
          end

          // Output truth table against every output select
          for (int sel = 0; sel < int'(RefOutCodes); sel++) begin
            for (int truth = 0; truth < 16; truth++) begin
              prog = ref_random_action();
              prog.width = widths[w];
              prog.cond[0] = forced_cond(mode0);
              prog.cond[1] = forced_cond(mode1);
              prog.out_sel = 3'(sel);
              prog.out_truth = 4'(truth);
              check(prog, $urandom(), $urandom(), $urandom(), $urandom());
            end
          end
        end
      end
    end
    end_group();
  endtask

  // Operand value: a corner half of the time
  function automatic bit [31:0] random_value(int unsigned v);
    bit [31:0] values[$];
    if ($urandom_range(1) == 0) return $urandom();
    corner_values(v, values);
    return values[$urandom_range(values.size()-1)];
  endfunction

  // Random legal programs on random operands
  task automatic sweep_random(int unsigned count);
    ref_prog_t   prog;
    int unsigned v;

    start_group("random");
    for (int unsigned i = 0; i < count; i++) begin
      prog = ref_random_action();
      v = ref_op_width(prog.width);
      if ($urandom_range(3) == 0) prog.k0 = random_value(v);
      if ($urandom_range(3) == 0) prog.k1 = random_value(v);
      check(prog, random_value(v), random_value(v), random_value(v), random_value(v));
      if (i % 250000 == 249999) $display("group random: %0d of %0d", i + 1, count);
    end
    end_group();
  endtask

  // Result module on its own
  task automatic sweep_result(int unsigned count);
    start_group("result");
    for (int unsigned i = 0; i < count; i++) begin
      check_result(3'($urandom_range(RefOutCodes - 1)), 4'($urandom()), 1'($urandom()),
                   1'($urandom()), $urandom(), $urandom(), $urandom(), $urandom());
    end
    end_group();
  endtask

  initial begin
    int unsigned random_checks;
    int unsigned result_checks;
    if (!$value$plusargs("random_checks=%d", random_checks)) random_checks = DefaultRandomChecks;
    if (!$value$plusargs("result_checks=%d", result_checks)) result_checks = DefaultResultChecks;
    checks = 0;
    mismatches = 0;

    check_model();
    sweep_opcodes();
    sweep_compares();
    sweep_selects();
    sweep_truth();
    sweep_random(random_checks);
    sweep_result(result_checks);

    $display("%0d checks, %0d mismatches", checks, mismatches);
    if (mismatches == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", mismatches);
    $finish;
  end

endmodule

// Sequential model of the stateful stage

module tcms_salu_ref
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    // Words shown on array_o, from word 0
    parameter  int unsigned PeekWords    = Words,
    localparam int unsigned ApbAddrWidth = 12,
    localparam int unsigned RegWidth     = 32
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Requests, seen in their acceptance cycle
    input  logic                          accept_i,
    input  logic       [  IndexWidth-1:0] req_index_i,
    input  logic       [   ProgWidth-1:0] req_prog_i,
    input  half_t                         req_a_i,
    input  half_t                         req_b_i,
    // Register transfers
    input  logic       [ApbAddrWidth-1:0] paddr_i,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic       [    RegWidth-1:0] pwdata_i,
    input  logic                          pready_i,
    // STATUS.READY of the stage
    input  logic                          ready_i,
    // Expected response, in the response cycle
    output logic                          rsp_valid_o,
    output half_t                         rsp_result_o,
    output pred_t                         rsp_pred_o,
    output logic                          rsp_error_o,
    // Expected CPU_RDATA and STATUS.BUSY
    output word_t                         rdata_o,
    output logic                          busy_o,
    // Expected refusal of a CMD write in its access cycle
    output logic                          cmd_write_o,
    output logic                          cmd_refused_o,
    // Op applied in this cycle, one cycle before it enters the pipeline
    output logic                          op_valid_o,
    output op_kind_e                      op_kind_o,
    output word_addr_t                    op_word_o,
    output logic                          op_changes_o,
    output logic                          apply_moves_o,
    // Register state in the layout of the stage's program fields
    output prog_t                         stage_o,
    output prog_t      [    Programs-1:0] table_o,
    output logic       [            15:0] cpu_addr_o,
    output logic       [            15:0] fill_count_o,
    output word_t                         wdata_o,
    // What the request of this cycle gives its action
    output action_t                       action_o,
    output half_t                         old_lo_o,
    output half_t                         old_hi_o,
    // What its own datapath instances gave back
    output half_t                         alu_lo_o,
    output half_t                         alu_hi_o,
    output pred_t                         pred_o,
    output half_t                         new_lo_o,
    output half_t                         new_hi_o,
    output half_t                         result_o,
    output word_t      [   PeekWords-1:0] array_o
);

  localparam int unsigned RegAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned ProgRegs = 9;
  localparam int unsigned Alus = 4;
  localparam int unsigned DoneDelay = Latency - 1;
  // Sums of bases, spans and CPU addresses, with room for a carry. A span wider than the index
  // may wrap, which is harmless because such a region is refused for its size anyway.
  localparam int unsigned SumWidth = ((IndexWidth > 16) ? IndexWidth : 16) + 2;

  typedef logic [RegWidth-1:0] reg_t;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef reg_t [ProgRegs-1:0] prog_regs_t;
  typedef logic [SumWidth-1:0] sum_t;

  // Register word offsets
  localparam reg_addr_t RegCmd = reg_addr_t'(12'h00C >> 2);
  localparam reg_addr_t RegCpuAddr = reg_addr_t'(12'h01C >> 2);
  localparam reg_addr_t RegFillCount = reg_addr_t'(12'h020 >> 2);
  localparam reg_addr_t RegWdataLo = reg_addr_t'(12'h024 >> 2);
  localparam reg_addr_t RegWdataHi = reg_addr_t'(12'h028 >> 2);
  localparam reg_addr_t RegStage = reg_addr_t'(12'h080 >> 2);

  // Staging registers in address order, and their defined bits
  localparam int unsigned Region = 0;
  localparam int unsigned Cond = 1;
  localparam int unsigned AluLo1 = 2;
  localparam int unsigned Out = 6;
  localparam int unsigned K0 = 7;
  localparam int unsigned K1 = 8;
  localparam reg_t DefinedBits[ProgRegs] = '{
      32'h01FF_FFFF,
      32'h03FF_03FF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_007F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  // Region fields of STAGE_REGION
  function automatic logic region_enable(reg_t value);
    return value[0];
  endfunction

  function automatic logic [2:0] region_width(reg_t value);
    return value[3:1];
  endfunction

  function automatic logic [4:0] region_size(reg_t value);
    return value[8:4];
  endfunction

  function automatic logic [15:0] region_base(reg_t value);
    return value[24:9];
  endfunction

  // Log2 of the entries in one word, for the five widths
  function automatic sum_t per_word_log2(logic [2:0] width);
    case (width)
      3'd0:    return 6;
      3'd1:    return 3;
      3'd2:    return 2;
      3'd3:    return 1;
      default: return 0;
    endcase
  endfunction

  // Words a region covers: max(1, 2^n / (64 / w))
  function automatic sum_t region_words(reg_t value);
    sum_t size;
    sum_t per_word;
    size = sum_t'(region_size(value));
    per_word = per_word_log2(region_width(value));
    return (size > per_word) ? sum_t'(1) << (size - per_word) : sum_t'(1);
  endfunction

  function automatic sum_t region_end(reg_t value);
    return sum_t'(region_base(value)) + region_words(value);
  endfunction

  // Reserved codes of a program
  function automatic logic reserved(prog_regs_t prog);
    logic bad;
    bad = 1'b0;
    for (int unit = 0; unit < 2; unit++) begin
      bad |= prog[Cond][16*unit+1+:3] > 3'd6;
      bad |= prog[Cond][16*unit+4+:3] > 3'd6;
      bad |= prog[Cond][16*unit+7+:3] > 3'd5;
    end
    for (int alu = 0; alu < Alus; alu++) begin
      bad |= prog[AluLo1+alu][3:0] > 4'd10;
      bad |= prog[AluLo1+alu][6:4] > 3'd6;
      bad |= prog[AluLo1+alu][9:7] > 3'd6;
    end
    bad |= prog[Out][2:0] > 3'd4;
    return bad;
  endfunction

  // Operation width mask
  function automatic half_t op_mask(logic [2:0] width);
    case (width)
      3'd0:    return 32'h0000_0001;
      3'd1:    return 32'h0000_00FF;
      3'd2:    return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // One condition unit of a STAGE_COND value
  function automatic cond_t cond_field(reg_t value, int unsigned unit);
    cond_t cond;
    cond.enable = value[16*unit];
    cond.sel_a  = operand_sel_e'(value[16*unit+1+:3]);
    cond.sel_b  = operand_sel_e'(value[16*unit+4+:3]);
    cond.cmp    = cmp_e'(value[16*unit+7+:3]);
    return cond;
  endfunction

  // One ALU of a STAGE_ALU value
  function automatic alu_t alu_field(reg_t value);
    alu_t alu;
    alu.op    = alu_op_e'(value[3:0]);
    alu.sel_a = operand_sel_e'(value[6:4]);
    alu.sel_b = operand_sel_e'(value[9:7]);
    alu.truth = value[13:10];
    return alu;
  endfunction

  // Program fields of the staging registers
  function automatic prog_t prog_fields(prog_regs_t regs);
    prog_t fields;
    fields.region = region_t'(regs[Region][$bits(region_t)-1:0]);
    fields.cond0  = cond_field(regs[Cond], 0);
    fields.cond1  = cond_field(regs[Cond], 1);
    fields.lo1    = alu_field(regs[AluLo1]);
    fields.lo2    = alu_field(regs[AluLo1+1]);
    fields.hi1    = alu_field(regs[AluLo1+2]);
    fields.hi2    = alu_field(regs[AluLo1+3]);
    fields.out    = '{truth: regs[Out][6:3], sel: out_sel_e'(regs[Out][2:0])};
    fields.k0     = regs[K0];
    fields.k1     = regs[K1];
    return fields;
  endfunction

  // Register state
  prog_regs_t                  stage_q;
  prog_regs_t                  table_q      [ Programs];
  logic       [          15:0] cpu_addr_q;
  logic       [          15:0] fill_count_q;
  word_t                       wdata_q;

  // Command state
  logic                        busy_q;
  logic                        pending_q;
  logic       [           2:0] cmd_op_q;
  sum_t                        cmd_addr_q;
  logic       [          15:0] cmd_left_q;
  word_t                       cmd_data_q;
  logic       [ DoneDelay-1:0] done_q;
  logic       [ DoneDelay-1:0] done_read_q;
  word_t                       done_data_q  [DoneDelay];
  word_t                       rdata_q;

  // Array and responses
  word_t                       array_q      [    Words];
  logic       [   Latency-1:0] rsp_valid_q;
  half_t                       rsp_result_q [  Latency];
  pred_t                       rsp_pred_q   [  Latency];
  logic       [   Latency-1:0] rsp_error_q;

  // Transfer decode
  logic                        write;
  reg_addr_t                   index;
  logic       [           2:0] cmd_op;
  logic       [           2:0] apply_prog;
  logic                        cpu_cmd;
  logic                        cpu_ok;
  logic                        apply;
  logic                        apply_ok;
  logic                        stage_write;
  reg_addr_t                   stage_index;

  // Request action
  logic                        in_build;
  prog_regs_t                  prog;
  logic       [           2:0] width;
  logic                        wide;
  logic       [IndexWidth-1:0] entry_index;
  sum_t                        req_word;
  half_t                       mask;
  word_t                       old_word;
  logic                        req_error;
  action_t                     action;
  half_t                       old_lo;
  half_t                       old_hi;
  half_t                       alu_lo;
  half_t                       alu_hi;
  half_t                       new_lo;
  half_t                       new_hi;
  pred_t                       pred;
  half_t                       result;
  word_t                       new_word;

  // Op of this cycle
  logic                        cpu_enter;
  word_t                       cpu_old;
  logic                        write_array;
  sum_t                        write_word;
  word_t                       write_value;

  // Decode the transfer
  assign write = psel_i && penable_i && pready_i && pwrite_i;
  assign index = paddr_i[ApbAddrWidth-1:2];
  assign cmd_op = pwdata_i[2:0];
  assign apply_prog = pwdata_i[6:4];
  assign cmd_write_o = write && index == RegCmd;
  assign stage_index = index - RegStage;
  assign stage_write = write && index >= RegStage && stage_index < reg_addr_t'(ProgRegs);

  // Check CPU commands
  assign cpu_cmd = cmd_op >= 3'd2 && cmd_op <= 3'd5;
  assign cpu_ok = ready_i && !busy_q && sum_t'(cpu_addr_q) < sum_t'(Words) &&
      (cmd_op != 3'd5 || (fill_count_q != '0 &&
                          sum_t'(cpu_addr_q) + sum_t'(fill_count_q) <= sum_t'(Words)));

  // Check APPLY against the staged program and the other enabled programs
  assign apply = cmd_write_o && cmd_op == 3'd1;

  always_comb begin
    logic clash;
    clash = 1'b0;
    for (int k = 0; k < Programs; k++) begin
      if (sum_t'(k) != sum_t'(apply_prog) && region_enable(
              table_q[k][Region]
          ) && region_width(
              table_q[k][Region]
          ) != region_width(
              stage_q[Region]
          ) && sum_t'(region_base(
              stage_q[Region]
          )) < region_end(
              table_q[k][Region]
          ) && sum_t'(region_base(
              table_q[k][Region]
          )) < region_end(
              stage_q[Region]
          )) begin
        clash = 1'b1;
      end
    end
    apply_ok = sum_t'(apply_prog) < sum_t'(Programs);
    if (region_enable(stage_q[Region])) begin
      apply_ok &= region_width(stage_q[Region]) <= 3'd4;
      apply_ok &= sum_t'(region_size(stage_q[Region])) <= sum_t'(IndexWidth);
      apply_ok &= !reserved(stage_q);
      apply_ok &= region_end(stage_q[Region]) <= sum_t'(Words);
      apply_ok &= !clash;
    end
  end

  assign cmd_refused_o = cmd_write_o &&
      ((cpu_cmd && !cpu_ok) || cmd_op > 3'd5 || (apply && !apply_ok));

  // Flag an APPLY that moves a region, for the covers
  always_comb begin
    reg_t old;
    old = apply_ok ? table_q[apply_prog[ProgIndexWidth-1:0]][Region] : '0;
    apply_moves_o = apply && apply_ok && region_enable(stage_q[Region]) &&
        (!region_enable(old) || old[24:1] != stage_q[Region][24:1]);
  end

  // Look up the request's program
  assign in_build = sum_t'(req_prog_i) < sum_t'(Programs);
  assign prog = in_build ? table_q[req_prog_i[ProgIndexWidth-1:0]] : '0;
  assign width = region_width(prog[Region]);
  assign wide = width == 3'd4;

  // Reject an index at or above the region size
  always_comb begin
    req_error = !in_build || !region_enable(prog[Region]);
    for (int i = 0; i < IndexWidth; i++) begin
      if (req_index_i[i] && i >= int'(region_size(prog[Region]))) begin
        req_error = 1'b1;
      end
    end
  end

  // Find the entry's word, base + (i >> log2(64 / w))
  always_comb begin
    unique case (width)
      3'd0:    entry_index = req_index_i >> 6;
      3'd1:    entry_index = req_index_i >> 3;
      3'd2:    entry_index = req_index_i >> 2;
      3'd3:    entry_index = req_index_i >> 1;
      default: entry_index = req_index_i;
    endcase
  end

  assign req_word = sum_t'(region_base(prog[Region])) + sum_t'(entry_index);
  assign mask = op_mask(width);
  assign old_word = array_q[req_word[WordAddrWidth-1:0]];

  // Extract the old halves, with the word seen as an array of entries
  always_comb begin
    logic [63:0][ 0:0] bits;
    logic [ 7:0][ 7:0] bytes;
    logic [ 3:0][15:0] shorts;
    logic [ 1:0][31:0] longs;
    bits   = old_word;
    bytes  = old_word;
    shorts = old_word;
    longs  = old_word;
    old_hi = '0;
    unique case (width)
      3'd0: old_lo = half_t'(bits[req_index_i[5:0]]);
      3'd1: old_lo = half_t'(bytes[req_index_i[2:0]]);
      3'd2: old_lo = half_t'(shorts[req_index_i[1:0]]);
      3'd3: old_lo = longs[req_index_i[0]];
      default: begin
        old_lo = longs[0];
        old_hi = longs[1];
      end
    endcase
  end

  // Build the action at the operation width
  always_comb begin
    action       = '0;
    action.width = width_e'(width);
    action.cond0 = cond_field(prog[Cond], 0);
    action.cond1 = cond_field(prog[Cond], 1);
    action.lo1   = alu_field(prog[AluLo1]);
    action.lo2   = alu_field(prog[AluLo1+1]);
    action.hi1   = alu_field(prog[AluLo1+2]);
    action.hi2   = alu_field(prog[AluLo1+3]);
    action.out   = '{truth: prog[Out][6:3], sel: out_sel_e'(prog[Out][2:0])};
    action.k0    = prog[K0] & mask;
    action.k1    = prog[K1] & mask;
    action.a     = req_a_i & mask;
    action.b     = req_b_i & mask;
  end

  // Run the conditions and ALUs, then the output select
  tcms_salu_alu u_alu (
      .action_i(action),
      .old_lo_i(old_lo),
      .old_hi_i(old_hi),
      .new_lo_o(alu_lo),
      .new_hi_o(alu_hi),
      .pred_o  (pred)
  );

  assign new_lo = alu_lo & mask;
  assign new_hi = wide ? alu_hi : '0;

  tcms_salu_result u_result (
      .out_i   (action.out),
      .old_lo_i(old_lo),
      .old_hi_i(old_hi),
      .new_lo_i(new_lo),
      .new_hi_i(new_hi),
      .pred_i  (pred),
      .result_o(result)
  );

  // Insert the new entry in the same view
  always_comb begin
    logic [63:0][ 0:0] bits;
    logic [ 7:0][ 7:0] bytes;
    logic [ 3:0][15:0] shorts;
    logic [ 1:0][31:0] longs;
    bits                     = old_word;
    bytes                    = old_word;
    shorts                   = old_word;
    longs                    = old_word;
    bits[req_index_i[5:0]]   = new_lo[0];
    bytes[req_index_i[2:0]]  = new_lo[7:0];
    shorts[req_index_i[1:0]] = new_lo[15:0];
    longs[req_index_i[0]]    = new_lo;
    unique case (width)
      3'd0:    new_word = bits;
      3'd1:    new_word = bytes;
      3'd2:    new_word = shorts;
      3'd3:    new_word = longs;
      default: new_word = {new_hi, new_lo};
    endcase
  end

  // Let a pending CPU word in when no request is accepted
  assign cpu_enter = pending_q && !accept_i;
  assign cpu_old   = array_q[cmd_addr_q[WordAddrWidth-1:0]];

  always_comb begin
    write_array = 1'b0;
    write_word  = '0;
    write_value = '0;
    if (accept_i && !req_error) begin
      write_array = 1'b1;
      write_word  = req_word;
      write_value = new_word;
    end else if (cpu_enter && cmd_op_q != 3'd2) begin
      write_array = 1'b1;
      write_word  = cmd_addr_q;
      write_value = (cmd_op_q == 3'd4) ? '0 : cmd_data_q;
    end
  end

  // Report the op of this cycle
  always_comb begin
    op_valid_o   = 1'b0;
    op_kind_o    = KIND_REQUEST;
    op_word_o    = '0;
    op_changes_o = 1'b0;
    if (accept_i) begin
      op_valid_o   = 1'b1;
      op_kind_o    = req_error ? KIND_ERROR : KIND_REQUEST;
      op_word_o    = word_addr_t'(req_word);
      op_changes_o = !req_error && new_word != old_word;
    end else if (cpu_enter) begin
      op_valid_o = 1'b1;
      op_word_o  = word_addr_t'(cmd_addr_q);
      case (cmd_op_q)
        3'd2:    op_kind_o = KIND_READ;
        3'd3:    op_kind_o = KIND_WRITE;
        3'd4:    op_kind_o = KIND_READ_CLEAR;
        default: op_kind_o = KIND_FILL;
      endcase
      op_changes_o = cmd_op_q != 3'd2 && write_value != cpu_old;
    end
  end

  // Registers that the model needs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      cpu_addr_q   <= '0;
      fill_count_q <= '0;
      wdata_q      <= '0;
      for (int k = 0; k < Programs; k++) begin
        table_q[k] <= '0;
      end
    end else if (write) begin
      if (stage_write) begin
        stage_q[stage_index] <= pwdata_i & DefinedBits[stage_index];
      end
      if (index == RegCpuAddr) begin
        cpu_addr_q <= pwdata_i[15:0];
      end
      if (index == RegFillCount) begin
        fill_count_q <= pwdata_i[15:0];
      end
      if (index == RegWdataLo) begin
        wdata_q[HalfWidth-1:0] <= pwdata_i;
      end
      if (index == RegWdataHi) begin
        wdata_q[WordWidth-1:HalfWidth] <= pwdata_i;
      end
      if (apply && apply_ok) begin
        table_q[apply_prog[ProgIndexWidth-1:0]] <= stage_q;
      end
    end
  end

  // Step through the words of a command
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      pending_q   <= 1'b0;
      cmd_op_q    <= '0;
      cmd_addr_q  <= '0;
      cmd_left_q  <= '0;
      cmd_data_q  <= '0;
      done_q      <= '0;
      done_read_q <= '0;
      rdata_q     <= '0;
      for (int d = 0; d < DoneDelay; d++) begin
        done_data_q[d] <= '0;
      end
    end else begin
      if (cmd_write_o && cpu_cmd && cpu_ok) begin
        busy_q     <= 1'b1;
        pending_q  <= 1'b1;
        cmd_op_q   <= cmd_op;
        cmd_addr_q <= sum_t'(cpu_addr_q);
        cmd_left_q <= (cmd_op == 3'd5) ? fill_count_q : 16'd1;
        cmd_data_q <= wdata_q;
      end else if (cpu_enter) begin
        pending_q  <= cmd_left_q != 16'd1;
        cmd_addr_q <= cmd_addr_q + 1;
        cmd_left_q <= cmd_left_q - 16'd1;
      end
      done_q[0]      <= cpu_enter && cmd_left_q == 16'd1;
      done_read_q[0] <= cpu_enter && (cmd_op_q == 3'd2 || cmd_op_q == 3'd4);
      done_data_q[0] <= cpu_old;
      for (int d = 1; d < DoneDelay; d++) begin
        done_q[d]      <= done_q[d-1];
        done_read_q[d] <= done_read_q[d-1];
        done_data_q[d] <= done_data_q[d-1];
      end
      if (done_read_q[DoneDelay-1]) begin
        rdata_q <= done_data_q[DoneDelay-1];
      end
      if (done_q[DoneDelay-1]) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Apply the op of this cycle to the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < Words; w++) begin
        array_q[w] <= '0;
      end
    end else if (write_array) begin
      array_q[write_word[WordAddrWidth-1:0]] <= write_value;
    end
  end

  // Delay each response to its cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
      rsp_error_q <= '0;
      for (int d = 0; d < Latency; d++) begin
        rsp_result_q[d] <= '0;
        rsp_pred_q[d]   <= '0;
      end
    end else begin
      rsp_valid_q[0]  <= accept_i;
      rsp_error_q[0]  <= req_error;
      rsp_result_q[0] <= req_error ? '0 : result;
      rsp_pred_q[0]   <= req_error ? '0 : pred;
      for (int d = 1; d < Latency; d++) begin
        rsp_valid_q[d]  <= rsp_valid_q[d-1];
        rsp_error_q[d]  <= rsp_error_q[d-1];
        rsp_result_q[d] <= rsp_result_q[d-1];
        rsp_pred_q[d]   <= rsp_pred_q[d-1];
      end
    end
  end

  assign rsp_valid_o  = rsp_valid_q[Latency-1];
  assign rsp_error_o  = rsp_error_q[Latency-1];
  assign rsp_result_o = rsp_result_q[Latency-1];
  assign rsp_pred_o   = rsp_pred_q[Latency-1];
  assign rdata_o      = rdata_q;
  assign busy_o       = busy_q;

  assign stage_o      = prog_fields(stage_q);
  assign cpu_addr_o   = cpu_addr_q;
  assign fill_count_o = fill_count_q;
  assign wdata_o      = wdata_q;
  assign action_o     = action;
  assign old_lo_o     = old_lo;
  assign old_hi_o     = old_hi;
  assign alu_lo_o     = alu_lo;
  assign alu_hi_o     = alu_hi;
  assign pred_o       = pred;
  assign new_lo_o     = new_lo;
  assign new_hi_o     = new_hi;
  assign result_o     = result;

  for (genvar k = 0; k < Programs; k++) begin : g_table
    assign table_o[k] = prog_fields(table_q[k]);
  end

  for (genvar w = 0; w < PeekWords; w++) begin : g_peek
    assign array_o[w] = array_q[w];
  end

endmodule

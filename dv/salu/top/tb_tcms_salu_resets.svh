// Resets, the clear after reset, and refused APPLYs and commands

  // Assert reset in the middle of a cycle, or early in it, and release it in
  // the middle of a later one; returns right at the release
  task automatic reset_release(int unsigned cycles, bit early = 1'b0);
    if (early) begin
      @(posedge clk);
      #(HalfPeriod / 4);
      rst_n = 1'b0;
      @(negedge clk);
    end else begin
      if (!at_negedge()) @(negedge clk);
      rst_n = 1'b0;
    end
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Commands all through the clear, back to back, until some time after it
  task automatic commands_through_clear(int unsigned first_op, bit odd);
    bit refused;
    bit [2:0] ops[3] = '{OpRead, OpWrite, OpFill};
    int unsigned k = first_op;
    int unsigned after = 0;
    if (odd) wait_cycles(1);
    while (after < 8 && cycle < release_cycle + 1000) begin
      apb_write_status(RegCmd, {29'd0, ops[k%3]}, refused);
      if (model.clear_known) after++;
      k++;
    end
  endtask

  // S3: READ, WRITE and FILL in the first cycle after reset, through the clear,
  // and right at its end
  task automatic test_clear_commands();
    bit refused;
    logic [31:0] value;
    bit [2:0] ops[3] = '{OpRead, OpWrite, OpFill};
    for (int unsigned round = 0; round < 12; round++) begin
      bit [2:0] op = ops[round%3];
      note($sformatf("reset, command %0d in the first cycle, setup %s", op,
                     round % 2 == 0 ? "in the release cycle" : "in the next cycle"));
      send(0, round, 1, 1);
      reset_release(1 + round % 3);

      // Setup in the release cycle or the one after it, with a request waiting
      if (round % 2 == 0) apb_write_status(RegCmd, {29'd0, op}, refused, cycle);
      else apb_write_status(RegCmd, {29'd0, op}, refused, cycle + 1);
      apb_write(RegFillCount, 3);
      apb_read(RegStatus, value);
      commands_through_clear(round, round % 4 >= 2);
      wait_quiet();
      apb_read(RegIntStatus, value);
      read_all_registers();
    end

    // Commands right after the end of the clear, polled through STATUS
    for (int unsigned round = 0; round < 6; round++) begin
      reset_release(2);
      apb_write(RegFillCount, 2);
      do apb_read(RegStatus, value); while (value[0] !== 1'b1 && errors == 0 && cycle < release_cycle + 400);
      if (round % 2 == 1) wait_cycles(1);
      apb_write_status(RegCmd, {29'd0, ops[round%3]}, refused);
      wait_quiet();
    end
    finish_checks();
  endtask

  // Random traffic cut by resets, with a request and an APB access in the
  // first cycle after each
  task automatic test_reset_traffic();
    random_source generator;
    bit refused;
    logic [31:0] value;
    for (int unsigned round = 0; round < 16; round++) begin
      int unsigned kind = round % 4;
      for (int unsigned p = 0; p < Programs; p++) load_program(p, random_region_program());
      generator = new(model, 100000);
      gap_percent = (round % 3 == 0) ? 0 : 20;
      source = generator;
      repeat ($urandom_range(6, 1)) begin
        wait_cycles($urandom_range(30, 1));
        random_register_action();
      end

      // Cut in mid-traffic, in a fill, in an APPLY window or right after a command
      case (kind)
        0: begin
          note("reset in mid-traffic");
          wait_cycles($urandom_range(5));
        end
        1: begin
          note("reset in a fill under traffic");
          apb_write(RegCpuWait, $urandom_range(1) ? 255 : 2);
          cpu_command(OpFill, $urandom_range(Words / 2), {$urandom, $urandom}, 64, refused);
          wait_cycles($urandom_range(20));
        end
        2: begin
          note("reset in an APPLY window");
          stage_program(random_region_program(0));
          apply_program($urandom_range(Programs - 1), refused);
          wait_cycles($urandom_range(2));
        end
        default: begin
          note("reset right after a command");
          cpu_command(OpReadClear, random_word(), 0, 1, refused);
          wait_cycles($urandom_range(6));
        end
      endcase
      source = null;
      reset_release(round % 5 == 0 ? 1 : $urandom_range(4, 1), round % 3 == 1);

      // A request is waiting, and an APB access starts at once
      send($urandom_range(Programs - 1), $urandom_range(7), 1, 2);
      case ($urandom_range(3))
        0: apb_read(RegStatus, value, cycle + round % 2);
        1: apb_write(RegStage, $urandom, cycle + round % 2);
        2: apb_read(RegRequests, value, cycle + round % 2);
        default: apb_write(RegIntEnable, $urandom, cycle + round % 2);
      endcase
      wait_ready();
      wait_quiet();
      read_all_registers();
      check_counters(" after the reset");
    end
    gap_percent = 0;
    finish_checks();
  endtask

  // APPLY refusals for every reason, and what is not refused
  task automatic test_refusals();
    ref_prog_t prog;
    ref_prog_t base_prog = prog_adder(RefWidth16, 64, 6);
    bit refused;
    logic [31:0] value;

    apb_write(RegIntEnable, 32'hF);
    load_program(0, prog_adder(RefWidth32, 0, 5));
    load_program(1, base_prog);

    // Entry width and size
    note("APPLY: width and size");
    for (int unsigned width = 5; width < 8; width++) begin
      prog = base_prog;
      prog.width = 3'(width);
      load_program(2, prog);
    end
    prog = prog_adder(RefWidth1, 1024, IndexWidth);
    load_program(2, prog);
    prog = prog_adder(RefWidth1, 0, IndexWidth + 1);
    load_program(2, prog);
    prog.size_log2 = 5'd31;
    load_program(2, prog);

    // Every select, compare, opcode and output field
    note("APPLY: reserved codes");
    for (int unsigned unit = 0; unit < 2; unit++) begin
      for (int unsigned enable = 0; enable < 2; enable++) begin
        prog = base_prog;
        prog.cond[unit].enable = 1'(enable);
        prog.cond[unit].sel_a = RefSelCodes;
        load_program(2, prog);
        prog = base_prog;
        prog.cond[unit].enable = 1'(enable);
        prog.cond[unit].sel_b = RefSelCodes;
        load_program(2, prog);
        for (int unsigned code = RefCmpCodes; code < 8; code++) begin
          prog = base_prog;
          prog.cond[unit].enable = 1'(enable);
          prog.cond[unit].cmp = 3'(code);
          load_program(2, prog);
        end
      end
    end
    for (int unsigned slot = 0; slot < 4; slot++) begin
      for (int unsigned code = RefOpCodes; code < 16; code++) begin
        prog = base_prog;
        prog.alu[slot].op = 4'(code);
        load_program(2, prog);
      end
      prog = base_prog;
      prog.alu[slot].sel_a = RefSelCodes;
      load_program(2, prog);
      prog = base_prog;
      prog.alu[slot].sel_b = RefSelCodes;
      load_program(2, prog);
    end
    for (int unsigned code = RefOutCodes; code < 8; code++) begin
      prog = base_prog;
      prog.out_sel = 3'(code);
      load_program(2, prog);
    end

    // Region end
    note("APPLY: region end");
    load_program(2, prog_adder(RefWidth64, Words - 4, 2));
    load_program(2, prog_adder(RefWidth64, Words - 3, 2));
    load_program(2, prog_adder(RefWidth8, Words - 1, 3));
    load_program(2, prog_adder(RefWidth8, Words - 1, 4));
    load_program(2, prog_adder(RefWidth1, 0, IndexWidth));
    load_program(2, prog_adder(RefWidth32, 65535, 0));

    // Overlap: another width refused, same width or a disabled program allowed
    note("APPLY: overlap");
    load_program(3, prog_adder(RefWidth8, 60, 5));
    load_program(3, prog_adder(RefWidth8, 63, 5));
    load_program(3, prog_adder(RefWidth8, 64, 5));
    load_program(3, prog_adder(RefWidth16, 70, 2));
    load_program(3, prog_adder(RefWidth16, 127, 2));
    load_program(3, prog_adder(RefWidth16, 128, 2));
    prog = prog_adder(RefWidth32, 0, 5);
    prog.enable = 1'b0;
    load_program(0, prog);
    load_program(3, prog_adder(RefWidth8, 0, 5));
    load_program(0, prog_adder(RefWidth32, 0, 5));
    load_program(0, prog_adder(RefWidth32, 100, 5));
    load_program(1, prog_adder(RefWidth16, 64, 6));

    // Disabled programs are never refused, whatever their fields
    note("APPLY: disabled with illegal fields");
    prog = base_prog;
    prog.enable = 1'b0;
    prog.width = 3'd7;
    prog.alu[RefHi2].op = 4'd15;
    prog.out_sel = 3'd7;
    prog.base = 16'hFFFF;
    load_program(4, prog);
    apb_write(RegStage, 32'hFFFF_FFFE);
    apb_write_status(RegCmd, 32'hFFFF_FF41, refused);
    apb_write(RegStage, 32'hFFFF_FFFF);
    apb_write_status(RegCmd, 32'hFFFF_FF41, refused);
    read_all_registers();

    // Requests still use the old fields after refusals
    for (int unsigned i = 0; i < 32; i++) send(i % 5, $urandom_range(40), $urandom, $urandom);
    wait_quiet();

    // Commands: busy, address, count, reserved codes
    note("commands: refusals");
    apb_write(RegCpuWait, 255);
    cpu_command(OpFill, 0, 64'h1234, 200, refused);
    cpu_command(OpRead, 5, 0, 1, refused);
    cpu_command(OpWrite, 5, 0, 1, refused);
    cpu_command(OpFill, 5, 0, 1, refused);
    cpu_command(OpReadClear, 5, 0, 1, refused);
    apb_write_status(RegCmd, 32'h1, refused);
    cpu_wait_idle();
    apb_write(RegCpuWait, 16);
    cpu_command(OpRead, Words, 0, 1, refused);
    cpu_command(OpWrite, 16'hFFFF, 0, 1, refused);
    cpu_command(OpReadClear, Words + 1, 0, 1, refused);
    cpu_command(OpFill, Words, 0, 1, refused);
    cpu_command(OpFill, 0, 0, 0, refused);
    cpu_command(OpFill, Words - 4, 0, 5, refused);
    cpu_command(OpFill, 3, 0, 16'hFFFF, refused);
    cpu_command(OpFill, Words - 4, 64'hABCD, 4, refused);
    cpu_wait_idle();
    cpu_command(OpRead, Words - 1, 0, 1, refused);
    cpu_wait_idle();
    // A command in the last busy cycle of the one before, and in the first free one
    for (int unsigned late = 0; late < 2; late++) begin
      longint access;
      apb_write(RegCpuAddr, 40 + late);
      access = cycle + 3;
      apb_write_status(RegCmd, {29'd0, OpWrite}, refused, access - 1);
      apb_write_status(RegCmd, {29'd0, OpRead}, refused, access + 6 + late - 1);
      if (refused == late) fail("command at the end of the one before not decided as expected");
      cpu_wait_idle();
    end
    // Bits other than OP do not matter to a CPU command
    apb_write(RegCpuAddr, 77);
    apb_write_status(RegCmd, 32'hFFFF_FF72, refused);
    cpu_wait_idle();
    apb_write_status(RegCmd, 32'h8000_0034, refused);
    cpu_wait_idle();
    for (int unsigned code = 6; code < 8; code++) apb_write_status(RegCmd, code, refused);
    apb_write_status(RegCmd, 0, refused);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, value);
    read_all_registers();
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_clear_commands", test_clear_commands())
  `TCMS_SALU_TEST("salu_reset_traffic", test_reset_traffic())
  `TCMS_SALU_TEST("salu_refusals", test_refusals())

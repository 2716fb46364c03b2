// Directed tests: smoke, widths, errors, registers and interrupts

  // Mapped register words of the build, for reset values and sweeps
  function automatic void mapped_registers(ref logic [11:0] list[$]);
    list.delete();
    for (int unsigned word = 0; word <= 'h30; word += 4) list.push_back(12'(word));
    for (int unsigned word = 'h40; word <= 'h50; word += 4) list.push_back(12'(word));
    for (int unsigned r = 0; r < RefStageRegs; r++) list.push_back(12'('h80 + 4 * r));
    for (int unsigned p = 0; p < Programs; p++) begin
      for (int unsigned r = 0; r < RefStageRegs; r++) list.push_back(12'('h100 + 'h40 * p + 4 * r));
    end
  endfunction

  // Read every mapped register; the model checks each value
  task automatic read_all_registers();
    logic [11:0] list[$];
    logic [31:0] value;
    mapped_registers(list);
    foreach (list[i]) apb_read(list[i], value);
  endtask

  // Smoke: one program, a few requests, the end checks
  task automatic test_smoke();
    logic [31:0] value;
    apb_read(RegId, value);
    apb_read(RegParams, value);
    apb_read(RegStatus, value);
    load_program(0, prog_adder(RefWidth32, 0, 4));
    for (int unsigned i = 0; i < 40; i++) send(0, i % 16, i + 1, 0);
    wait_quiet();
    for (int unsigned i = 0; i < 16; i++) send(0, i, 32'hFFFF_FFF0, 0);
    wait_quiet();
    finish_checks();
  endtask

  // Every width with an adder and a random action, at full rate and with gaps
  task automatic test_widths();
    ref_prog_t prog;
    int unsigned lane = Words / 8;
    for (int unsigned width = 0; width <= 4; width++) begin
      int unsigned size_log2 = 4 + ref_entries_log2(3'(width));
      load_program(width, prog_adder(3'(width), width * lane, size_log2));
      note($sformatf("width %0d bits, %0d entries from word %0d", ref_entry_bits(3'(width)),
                     1 << size_log2, width * lane));
      for (int unsigned i = 0; i < 200; i++) begin
        send(width, $urandom_range((1 << size_log2) - 1), $urandom, $urandom);
      end
      for (int unsigned i = 0; i < (1 << size_log2); i++) send(width, i, i * 3 + 1, i);
    end
    wait_quiet();
    check_counters(" after the adders");

    // Random actions on the same regions, with gaps
    gap_percent = 30;
    for (int unsigned width = 0; width <= 4; width++) begin
      int unsigned size_log2 = 3 + ref_entries_log2(3'(width));
      prog = prog_random(3'(width), width * lane + 2, size_log2);
      load_program(width + 3 < Programs ? width + 3 : width, prog);
      note($sformatf("random action: %s", ref_prog_string(prog)));
      for (int unsigned i = 0; i < 300; i++) begin
        send(width + 3 < Programs ? width + 3 : width, $urandom_range((1 << size_log2) - 1),
             $urandom, $urandom);
      end
      wait_quiet();
    end
    gap_percent = 0;
    finish_checks();
  endtask

  // Requests that make no access
  task automatic test_errors();
    ref_prog_t prog;
    logic [31:0] value;
    apb_write(RegIntEnable, 32'h1);

    // Disabled programs
    for (int unsigned p = 0; p < Programs; p++) send(p, $urandom_range(15), $urandom, $urandom);
    wait_quiet();
    apb_read(RegErrors, value);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'hF);

    // Index outside the region, for every width
    for (int unsigned width = 0; width <= 4; width++) begin
      int unsigned size_log2 = 2 + width;
      load_program(width, prog_adder(3'(width), width * 16, size_log2));
      send(width, (1 << size_log2) - 1, 1, 1);
      send(width, 1 << size_log2, 1, 1);
      send(width, (1 << size_log2) + 1, 1, 1);
      send(width, (longint'(1) << IndexWidth) - 1, 1, 1);
      send(width, 0, 5, 5);
      send(width, $urandom_range((1 << IndexWidth) - 1, 1 << size_log2), 2, 2);
      send(width, (1 << size_log2) - 1, 3, 3);
    end

    // A region of the whole index space has no outside
    prog = prog_adder(RefWidth1, 0, IndexWidth);
    load_program(5, prog);
    send(5, (longint'(1) << IndexWidth) - 1, 1, 0);
    send(5, 0, 1, 0);
    wait_quiet();
    apb_read(RegIntStatus, value);
    apb_read(RegErrors, value);

    // Disable a program by APPLY with ENABLE 0
    prog = ref_random_action();
    prog.enable = 1'b0;
    load_program(2, prog);
    for (int unsigned i = 0; i < 10; i++) send(2, i, 1, 1);
    send(3, 0, 7, 7);
    wait_quiet();
    read_all_registers();
    finish_checks();
  endtask

  // Register map: reset values, access types, unmapped addresses
  task automatic test_registers();
    logic [11:0] list[$];
    logic [31:0] value;
    bit slverr;

    // Reset values
    note("reset values");
    read_all_registers();

    // Read-write registers read back, undefined bits read 0
    note("read-write registers");
    for (int unsigned round = 0; round < 4; round++) begin
      apb_write(RegIntEnable, $urandom);
      apb_write(RegCpuWait, $urandom);
      apb_write(RegCpuAddr, $urandom);
      apb_write(RegFillCount, $urandom);
      apb_write(RegWdataLo, $urandom);
      apb_write(RegWdataHi, $urandom);
      for (int unsigned r = 0; r < RefStageRegs; r++) apb_write(12'(RegStage + 4 * r), $urandom);
      read_all_registers();
    end

    // Read-only registers ignore writes without error
    note("read-only registers");
    apb_write(RegId, $urandom);
    apb_write(RegParams, $urandom);
    apb_write(RegStatus, $urandom);
    apb_write(RegRdataLo, $urandom);
    apb_write(RegRdataHi, $urandom);
    for (int unsigned p = 0; p < Programs; p++) begin
      for (int unsigned r = 0; r < RefStageRegs; r++) apb_write(12'('h100 + 'h40 * p + 4 * r), $urandom);
    end
    apb_read(RegCmd, value);
    read_all_registers();

    // Address bits 1 and 0 are ignored
    note("byte address bits");
    for (int unsigned i = 0; i < 32; i++) begin
      mapped_registers(list);
      apb_read(list[$urandom_range(list.size() - 1)] | 12'($urandom_range(3)), value);
    end
    apb_write(RegCpuWait | 12'h3, 32'h55);
    apb_write(RegWdataLo | 12'h1, 32'h1234_5678);
    apb_read(RegCpuWait, value);
    apb_read(RegWdataLo, value);

    // Unmapped addresses: error, read 0, no change
    note("unmapped addresses");
    for (int unsigned word = 'h34; word < 'h40; word += 4) begin
      apb_transfer(1'b0, 12'(word), 0, value, slverr);
      apb_transfer(1'b1, 12'(word), $urandom, value, slverr);
    end
    for (int unsigned word = 'h54; word < 'h80; word += 4) begin
      apb_transfer(1'b1, 12'(word), $urandom, value, slverr);
      apb_transfer(1'b0, 12'(word), 0, value, slverr);
    end
    for (int unsigned word = 'hA4; word < 'h100; word += 4) begin
      apb_transfer(1'b1, 12'(word), $urandom, value, slverr);
      apb_transfer(1'b0, 12'(word), 0, value, slverr);
    end
    for (int unsigned p = 0; p < 16; p++) begin
      for (int unsigned word = 'h24; word < 'h40; word += 4) begin
        apb_transfer(1'b1, 12'('h100 + 'h40 * p + word), $urandom, value, slverr);
        apb_transfer(1'b0, 12'('h100 + 'h40 * p + word), 0, value, slverr);
      end
    end
    for (int unsigned word = 'h100 + 'h40 * Programs; word < 'h1000; word += 4) begin
      apb_transfer(1'b0, 12'(word), 0, value, slverr);
      if (word % 64 == 0) apb_transfer(1'b1, 12'(word), $urandom, value, slverr);
    end
    read_all_registers();

    // Counters clear on a write of any value
    note("counters");
    load_program(1, prog_adder(RefWidth16, 8, 4));
    for (int unsigned i = 0; i < 20; i++) send(1, i, 1, 0);
    for (int unsigned i = 0; i < 3; i++) send(0, i, 1, 0);
    check_counters();
    apb_write(RegRequests, 0);
    apb_write(RegRamReads, $urandom);
    apb_write(RegRamWrites, 32'hFFFF_FFFF);
    apb_write(RegErrors, 1);
    apb_write(RegBubbles, 0);
    read_all_registers();
    for (int unsigned i = 0; i < 5; i++) send(1, i, 1, 0);
    check_counters();

    // INT_STATUS is write-one-to-clear
    note("interrupt status");
    send(0, 0, 0, 0);
    wait_quiet();
    apb_write(RegStatus + 12'h4, 32'h0);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'h0);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'hE);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'h1);
    apb_read(RegIntStatus, value);
    finish_checks();
  endtask

  // Every interrupt source, its enable and its clear
  task automatic test_interrupts();
    logic [31:0] value;
    bit refused;
    bit [63:0] data;
    ref_prog_t prog;
    longint at;

    load_program(0, prog_adder(RefWidth8, 0, 5));
    for (int unsigned source_bit = 0; source_bit < 4; source_bit++) begin
      note($sformatf("interrupt bit %0d", source_bit));
      apb_write(RegIntEnable, 32'(1 << source_bit));
      case (source_bit)
        IntReqError: send(0, 1 << 5, 1, 1);
        IntApplyRefused: begin
          prog = prog_adder(RefWidth8, 0, 5);
          prog.out_sel = 3'd6;
          stage_program(prog);
          apply_program(0, refused);
        end
        IntCmdRefused: cpu_command(OpRead, Words, 0, 1, refused);
        default: cpu_read(3, data);
      endcase
      wait_quiet();
      apb_read(RegIntStatus, value);
      apb_write(RegIntEnable, 32'hF);
      apb_write(RegIntEnable, 32'h0);
      apb_write(RegIntEnable, 32'(1 << source_bit));
      apb_write(RegIntStatus, ~32'(1 << source_bit));
      apb_write(RegIntStatus, 32'(1 << source_bit));
      wait_cycles(3);
    end

    // A clear in the cycle of the event keeps the bit: an error response
    note("clear in the cycle of the event");
    apb_write(RegIntEnable, 32'hF);
    at = cycle + 4;
    send_at(at, 0, 1 << 5, 1, 1);
    apb_write(RegIntStatus, 32'hF, at + Latency - 1);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'hF);

    // ... and the end of a command
    apb_write(RegCpuAddr, 7);
    at = cycle + 3;
    apb_write_status(RegCmd, {29'd0, OpRead}, refused, at);
    apb_write(RegIntStatus, 32'hF, at + 1 + 5);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'hF);

    // A clear in the first cycle that the bit reads 1 clears it
    note("clear in the first cycle of the bit");
    at = cycle + 4;
    send_at(at, 0, 1 << 5, 1, 1);
    apb_write(RegIntStatus, 32'hF, at + Latency);
    apb_read(RegIntStatus, value);
    apb_write(RegCpuAddr, 9);
    at = cycle + 3;
    apb_write_status(RegCmd, {29'd0, OpRead}, refused, at);
    apb_write(RegIntStatus, 32'hF, at + 1 + 6);
    apb_read(RegIntStatus, value);
    apb_write(RegIntStatus, 32'hF);

    // Several at once, irq follows the enabled ones
    send(0, 1 << 6, 0, 0);
    cpu_command(OpFill, 0, 0, 0, refused);
    wait_quiet();
    for (int unsigned mask = 0; mask < 16; mask++) apb_write(RegIntEnable, mask);
    apb_write(RegIntStatus, 32'h5);
    apb_write(RegIntStatus, 32'hA);
    apb_read(RegIntStatus, value);
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_smoke", test_smoke())
  `TCMS_SALU_TEST("salu_widths", test_widths())
  `TCMS_SALU_TEST("salu_errors", test_errors())
  `TCMS_SALU_TEST("salu_registers", test_registers())
  `TCMS_SALU_TEST("salu_interrupts", test_interrupts())

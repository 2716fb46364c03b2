// Directed tests of runs on one word, CPU edges, clear races, APPLY windows and resets

  // Index of field f of word w of a program's region
  function automatic longint unsigned review_index(bit [2:0] width, int unsigned word,
                                                   int unsigned field);
    return (longint'(word) << ref_entries_log2(width)) + field;
  endfunction

  // Kinds that end a run of requests on one word
  typedef enum int {
    EndIdle,
    EndOtherWord,
    EndError,
    EndRead,
    EndWrite,
    EndReadClear,
    EndFill,
    EndKinds
  } run_end_e;

  function automatic string run_end_name(run_end_e kind);
    case (kind)
      EndIdle: return "gap";
      EndOtherWord: return "other word";
      EndError: return "error";
      EndRead: return "READ";
      EndWrite: return "WRITE";
      EndReadClear: return "READ_CLEAR";
      default: return "fill word";
    endcase
  endfunction

  // A run of requests on word 1 entering from cycle first, one per cycle,
  // ended by one op in first + length, then requests on the word at the
  // distances in after
  task automatic run_case(int unsigned prog, int unsigned length, bit same_field, run_end_e ending,
                          int unsigned after);
    ref_prog_t fields = model.programs[prog];
    int unsigned entries = 1 << ref_entries_log2(fields.width);
    int unsigned word = fields.base + 1;
    longint first;
    longint end_cycle;
    bit refused;
    bit [2:0] op;

    // Command registers first, so that only the CMD write is pinned
    if (ending inside {EndRead, EndWrite, EndReadClear, EndFill}) begin
      apb_write(RegCpuAddr, word);
      apb_write(RegWdataLo, $urandom);
      apb_write(RegWdataHi, $urandom);
      apb_write(RegFillCount, 1);
    end
    wait_quiet();
    first = cycle + 8;
    end_cycle = first + length;

    // Run, accepted a cycle before each entry
    for (int unsigned k = 0; k < length; k++) begin
      int unsigned field = same_field ? 0 : (k % entries);
      send_at(first + k - 1, prog, review_index(fields.width, 1, field), $urandom_range(3
              ) == 0 ? $urandom : $urandom_range(2), $urandom_range(2));
    end

    // End of the run
    case (ending)
      EndOtherWord: send_at(end_cycle - 1, prog, review_index(fields.width, 0, 0), 1, 1);
      EndError: send_at(end_cycle - 1, prog, longint'(1) << fields.size_log2, 1, 1);
      EndRead, EndWrite, EndReadClear, EndFill: begin
        op = ending == EndRead ? OpRead : ending == EndWrite ? OpWrite :
              ending == EndReadClear ? OpReadClear : OpFill;
        apb_write_status(RegCmd, {29'd0, op}, refused, end_cycle - 3);
        if (refused) fail("a pinned command was refused");
      end
      default: ;
    endcase

    // Requests on the same word after the end
    for (int unsigned d = 1; d <= 4; d++) begin
      if (after[d-1]) begin
        send_at(end_cycle + d - 1, prog, review_index(
                fields.width, 1, $urandom_range(1) ? 0 : $urandom_range(entries - 1)), $urandom_range(
                2), $urandom_range(2));
      end
    end
    wait_quiet();
    check_counters($sformatf(
                   " (run of %0d on %s, then %s, after 0x%0h, width %0d)",
                   length,
                   same_field ? "one field" : "fields",
                   run_end_name(
                       ending
                   ),
                   after,
                   ref_entry_bits(
                       fields.width
                   )
                   ));
  endtask

  // Runs of one to four requests on one word, each ended by every kind of op
  task automatic test_review_runs();
    bit refused;
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned width = 0; width <= 4; width++) begin
        int unsigned size_log2 = ref_entries_log2(3'(width)) + 1;
        if (round == 0) load_program(width, prog_adder(3'(width), 16 * width + 8, size_log2));
        else load_program(width, prog_random(3'(width), 16 * width + 8, size_log2));
      end
      apb_write(RegCpuWait, round == 0 ? 1 : 0);
      for (int unsigned width = 0; width <= 4; width++) begin
        note($sformatf(
             "runs on width %0d bits, %s",
             ref_entry_bits(
                 3'(width)
             ),
             round == 0 ? "adders" : "random actions"
             ));
        for (int unsigned length = 1; length <= 4; length++) begin
          for (int unsigned same = 0; same < 2; same++) begin
            for (int ending = EndIdle; ending < EndKinds; ending++) begin
              for (int unsigned after = 0; after < 16; after += (after < 2 ? 1 : 3)) begin
                run_case(width, length, same == 1, run_end_e'(ending), after);
              end
            end
          end
        end
      end
    end
    finish_checks();
  endtask

  // Requests on few words with errors, from overlapping programs of one width
  class storm_source extends req_source;
    int unsigned     width;
    int unsigned     entries;
    int unsigned     size_log2;
    longint unsigned left;

    virtual function bit next(output req_item_t item);
      int unsigned word;
      int unsigned field;
      if (left == 0) return 1'b0;
      left--;
      item.idle = 1'b0;
      item.at = -1;
      item.prog = $urandom_range(9) == 0 ? 2 : ($urandom_range(3) == 0 ? 1 : 0);
      word = $urandom_range(15) == 0 ? 2 : $urandom_range(1);
      case ($urandom_range(
          3
      ))
        0: field = 0;
        1: field = 1 % entries;
        2: field = entries - 1;
        default: field = $urandom_range(entries - 1);
      endcase
      item.index = (longint'(word) << ref_entries_log2(3'(width))) + field;
      item.a = $urandom_range(3) == 0 ? $urandom : $urandom_range(3);
      item.b = $urandom_range(3) == 0 ? $urandom : $urandom_range(3);
      return 1'b1;
    endfunction
  endclass

  bit storm_running = 1'b0;

  // CPU commands on the words of the storm, with random waits
  task automatic storm_commands(int unsigned base);
    bit refused;
    bit [2:0] ops[4] = '{OpRead, OpWrite, OpReadClear, OpFill};
    int unsigned waits[5] = '{0, 1, 2, 3, 255};
    while (storm_running) begin
      bit [2:0] op = ops[$urandom_range(3)];
      if ($urandom_range(5) == 0) apb_write(RegCpuWait, waits[$urandom_range(3)]);
      if ($urandom_range(40) == 0) apb_write(RegCpuWait, waits[4]);
      cpu_command(op, base - 1 + $urandom_range(3), {$urandom, $urandom}, $urandom_range(3, 1),
                  refused);
      cpu_wait_idle();
      wait_cycles($urandom_range(4));
    end
  endtask

  // Counter and interrupt clears at random moments
  task automatic storm_clears();
    logic [11:0] counters[5] = '{RegRequests, RegRamReads, RegRamWrites, RegErrors, RegBubbles};
    while (storm_running) begin
      wait_cycles($urandom_range(20));
      if ($urandom_range(1)) apb_write(counters[$urandom_range(4)], $urandom);
      else apb_write(RegIntStatus, $urandom_range(15));
    end
  endtask

  // Dense mix of requests, errors, CPU ops and non-moving APPLYs on two words
  task automatic test_review_storm();
    storm_source generator = new();
    bit refused;
    apb_write(RegIntEnable, 4'hF);
    for (int unsigned round = 0; round < 20; round++) begin
      int unsigned width = round % 5;
      int unsigned size_log2 = ref_entries_log2(3'(width)) + 1;
      int unsigned base = 40 + 4 * round;
      ref_prog_t   disabled = prog_random(3'(width), base, size_log2);
      disabled.enable = 1'b0;
      note($sformatf(
           "storm %0d on words %0d and %0d, width %0d bits",
           round,
           base,
           base + 1,
           ref_entry_bits(
               3'(width)
           )
           ));
      load_program(0, prog_random(3'(width), base, size_log2));
      load_program(1, prog_random(3'(width), base + (round % 2), size_log2));
      load_program(2, disabled);
      generator.width = width;
      generator.entries = 1 << ref_entries_log2(3'(width));
      generator.size_log2 = size_log2;
      generator.left = 3000;
      gap_percent = (round / 5) * 15;
      gap_max = 3;
      storm_running = 1'b1;
      source = generator;
      fork
        storm_commands(base);
        storm_clears();
        begin
          for (int unsigned k = 0; k < 6; k++) begin
            wait_cycles($urandom_range(200, 50));
            stage_program(prog_random(3'(width), base + (round % 2), size_log2));
            apply_program(1, refused);
          end
          while (generator.left != 0) wait_cycles(16);
          storm_running = 1'b0;
        end
      join
      source = null;
      gap_percent = 0;
      check_counters($sformatf(" (storm %0d)", round));
    end
    finish_checks();
  endtask

  // Commands tried back to back against the end of busy, under traffic
  task automatic test_review_cpu_edges();
    region_source generator;
    bit refused;
    bit [2:0] ops[4] = '{OpRead, OpWrite, OpReadClear, OpFill};
    int unsigned waits[3] = '{0, 1, 255};
    load_program(0, prog_random(RefWidth16, 300, 6));
    load_program(1, prog_random(RefWidth16, 301, 5));
    generator = new(model, 0, 1, 64);
    for (int unsigned round = 0; round < 36; round++) begin
      int unsigned cpu_wait = waits[round%3];
      int unsigned count = (round % 4 == 3) ? 3 : 1;
      note($sformatf(
           "commands at the end of busy, CPU_WAIT %0d, fill of %0d, gaps %0d%%",
           cpu_wait,
           count,
           (round / 12) * 30
           ));
      apb_write(RegCpuWait, cpu_wait);
      apb_write(RegFillCount, count);
      apb_write(RegCpuAddr, 300 + round % 8);
      gap_percent = (round / 12) * 30;
      generator.left = cpu_wait == 255 ? 3000 : 400;
      source = generator;
      wait_cycles(round % 2);
      for (int unsigned k = 0; k < 6; k++) begin
        // First command, then the next one tried in every transfer until accepted
        apb_write_status(RegCmd, {29'd0, ops[(round+k)%4]}, refused);
        do begin
          apb_write_status(RegCmd, {29'd0, ops[(round+k+1)%4]}, refused);
        end while (refused && generator.left != 0);
        cpu_wait_idle();
        wait_cycles(k % 2);
      end
      source = null;
      gap_percent = 0;
      wait_quiet();
    end

    // Fill of the whole array under full load, at CPU_WAIT 1
    note("fill of the whole array under full load");
    apb_write(RegCpuWait, 1);
    generator.left = 4 * Words;
    source = generator;
    wait_cycles(20);
    cpu_command(OpFill, 0, 64'h0123_4567_89ab_cdef, Words, refused);
    while (model.status_busy(cycle)) wait_cycles(64);
    cpu_wait_idle();
    source = null;
    check_counters(" (whole-array fill)");
    finish_checks();
  endtask

  // Reset in the middle of a fill, a bubble, an APPLY window and a response
  task automatic test_review_reset_states();
    region_source generator;
    bit refused;
    for (int unsigned round = 0; round < 24; round++) begin
      load_program(0, prog_adder(RefWidth32, 500, 6));
      load_program(1, prog_adder(RefWidth32, 500, 5));
      apb_write(RegIntEnable, 4'hF);
      apb_write(RegCpuWait, round % 3 == 0 ? 0 : round % 3 == 1 ? 1 : 255);
      generator = new(model, 0, 1000, 64);
      source = generator;
      wait_cycles(5);
      case (round % 4)
        0: begin
          note("reset during a fill");
          cpu_command(OpFill, 400, 64'hffff_0000_ffff_0000, 40, refused);
        end
        1: begin
          note("reset during a pending READ_CLEAR");
          cpu_command(OpReadClear, 501, 0, 1, refused);
        end
        2: begin
          note("reset in an APPLY window");
          stage_program(prog_adder(RefWidth32, 510 + round, 6));
          apply_program(0, refused);
        end
        default: begin
          note("reset with responses in flight and a W1C");
          apb_write(RegIntStatus, 4'hF);
        end
      endcase
      wait_cycles(round / 4);
      source = null;
      req_queue.delete();
      reset_and_wait(1 + round % 3);
      generator = new(model, 0, 40, 64);
      load_program(0, prog_adder(RefWidth32, 500, 6));
      source = generator;
      cpu_fill(500, 4, 64'h1);
      source = null;
      check_counters($sformatf(" (reset round %0d)", round));
    end
    finish_checks();
  endtask

  // Counter clears and W1C writes pinned around the cycle of each event
  task automatic test_review_clear_races();
    region_source generator;
    logic [31:0] value;
    bit refused;
    logic [11:0] counters[4] = '{RegRequests, RegRamReads, RegRamWrites, RegErrors};
    load_program(0, prog_adder(RefWidth8, 0, 5));
    apb_write(RegIntEnable, 4'hF);

    // Requests, reads, writes and errors of one request each
    foreach (counters[c]) begin
      for (int signed offset = -1; offset <= 8; offset++) begin
        longint at = cycle + 6;
        note($sformatf("clear of counter 0x%0h at offset %0d from an acceptance", counters[c], offset
             ));
        send_at(at, 0, offset % 2 == 0 ? 1 : 1 << 5, 3, 3);
        apb_write(counters[c], $urandom, at + offset - 1);
        wait_quiet();
        apb_read(counters[c], value);
        apb_write(RegIntStatus, 4'hF);
      end
    end

    // W1C of REQ_ERROR around an error response
    for (int signed offset = 3; offset <= 8; offset++) begin
      longint at = cycle + 6;
      note($sformatf("W1C at offset %0d from an error request", offset));
      send_at(at, 0, 1 << 5, 3, 3);
      apb_write(RegIntStatus, 4'hF, at + offset - 1);
      wait_quiet();
      apb_read(RegIntStatus, value);
      apb_write(RegIntStatus, 4'hF);
    end

    // Bubbles under full load, cleared at and around the bubble
    generator = new(model, 0, 1, 32);
    for (int unsigned cpu_wait = 1; cpu_wait <= 3; cpu_wait++) begin
      for (int unsigned delay = 0; delay <= 2; delay++) begin
        note($sformatf(
             "clear of BUBBLES, CPU_WAIT %0d, %0d cycles after the first chance", cpu_wait, delay));
        apb_write(RegCpuWait, cpu_wait);
        apb_write(RegCpuAddr, 3);
        generator.left = 100;
        source = generator;
        wait_cycles(10);
        apb_write_status(RegCmd, {29'd0, OpRead}, refused);
        wait_cycles(delay);
        apb_write(RegBubbles, 0);
        source = null;
        wait_quiet();
        apb_read(RegBubbles, value);
        apb_write(RegIntStatus, 4'hF);
      end
    end
    finish_checks();
  endtask

  // A second command pinned one cycle before and in the cycle in which BUSY falls
  task automatic test_review_last_busy();
    bit refused;
    bit [2:0] ops[4] = '{OpRead, OpWrite, OpReadClear, OpFill};
    load_program(0, prog_adder(RefWidth32, 0, 5));
    for (int unsigned round = 0; round < 16; round++) begin
      for (int unsigned late = 0; late < 2; late++) begin
        bit [2:0] op = ops[round%4];
        int unsigned count = round % 8 >= 4 ? 2 : 1;
        longint access;
        longint fall;
        apb_write(RegCpuAddr, 20 + round);
        apb_write(RegFillCount, count);
        apb_write(RegCpuWait, 0);
        wait_quiet();
        access = cycle + 4;
        apb_write_status(RegCmd, {29'd0, op}, refused, access - 1);

        // With no traffic each word enters one cycle after it is pending
        fall = access + 1 + (op == OpFill ? count : 1) + 5;
        apb_write_status(RegCmd, {29'd0, ops[(round+1)%4]}, refused, fall - 2 + late);
        note($sformatf(
             "command %0d with its %s the cycle BUSY falls: %s",
             ops[(round+1)%4],
             late ? "access in" : "access one cycle before",
             refused ? "refused" : "accepted"
             ));
        if (refused != apb_expected.command_refused) fail("refusal differs from the model");
        cpu_wait_idle();
        wait_quiet();
        apb_write(RegIntStatus, 4'hF);
      end
    end
    finish_checks();
  endtask

  // A CPU word and its bubble pinned around the window of an APPLY, under full load
  task automatic test_review_apply_bubble();
    region_source generator;
    bit refused;
    int unsigned moves = 0;
    load_program(0, prog_random(RefWidth16, 600, 5));
    load_program(1, prog_random(RefWidth16, 601, 4));
    generator = new(model, 0, 1, 32);
    for (int unsigned cpu_wait = 0; cpu_wait <= 3; cpu_wait++) begin
      for (int signed offset = -6; offset <= 6; offset++) begin
        ref_prog_t prog;
        longint access;
        if (offset > -2 && offset < 2) continue;
        prog = prog_random(RefWidth16, 600 + (moves % 3), 5);
        if (offset % 2 == 0) prog = same_region_program(0);
        moves++;
        note($sformatf("CPU_WAIT %0d, APPLY %0d cycles from the command", cpu_wait, offset));
        apb_write(RegCpuWait, cpu_wait);
        apb_write(RegCpuAddr, 600 + moves % 4);
        stage_program(prog);
        generator.left = 60;
        source = generator;
        access = cycle + 12;
        if (offset < 0) begin
          apply_program(0, refused, access + offset - 1);
          apb_write_status(RegCmd, {29'd0, moves % 2 == 0 ? OpRead : OpReadClear}, refused,
                           access - 1);
        end else begin
          apb_write_status(RegCmd, {29'd0, moves % 2 == 0 ? OpRead : OpReadClear}, refused,
                           access - 1);
          apply_program(0, refused, access + offset - 1);
        end
        cpu_wait_idle();
        source = null;
        wait_quiet();
      end
    end
    check_counters(" (APPLY and bubbles)");
    finish_checks();
  endtask

  // Region-moving APPLYs in every transfer through the end of the clear
  task automatic test_review_apply_clear();
    bit refused;
    region_source generator;
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned applies = 0;
      note($sformatf("APPLYs through the clear, round %0d", round));
      generator = new(model, 0, 400, 32);
      source = generator;
      reset_dut(1 + round % 3);
      wait_cycles(round % 2);
      stage_program(prog_adder(RefWidth8, 700 + round, 5));
      while (!model.clear_known || applies < 12) begin
        ref_prog_t prog = prog_adder(RefWidth8, 700 + (applies % 2), 5);
        if (model.clear_known) applies++;
        apb_write(RegStage, ref_stage_reg(prog, RefStageRegion));
        apply_program(0, refused);
      end
      source = null;
      wait_quiet();
    end
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_rtl_review_runs", test_review_runs())
  `TCMS_SALU_TEST("salu_rtl_review_storm", test_review_storm())
  `TCMS_SALU_TEST("salu_rtl_review_cpu_edges", test_review_cpu_edges())
  `TCMS_SALU_TEST("salu_rtl_review_reset_states", test_review_reset_states())
  `TCMS_SALU_TEST("salu_rtl_review_clear_races", test_review_clear_races())
  `TCMS_SALU_TEST("salu_rtl_review_last_busy", test_review_last_busy())
  `TCMS_SALU_TEST("salu_rtl_review_apply_bubble", test_review_apply_bubble())
  `TCMS_SALU_TEST("salu_rtl_review_apply_clear", test_review_apply_clear())

// Random tests: programs, requests, commands and APPLYs at once

  // Requests over the active programs, with a share on recent entries
  class random_source extends req_source;
    tcms_salu_ref    model_ref;
    longint unsigned left;
    int unsigned     hot_percent;
    int unsigned     outside_percent;
    int unsigned     small_percent;
    req_item_t       recent[8];
    int unsigned     recent_count;
    int unsigned     recent_next;

    function new(tcms_salu_ref model_ref, longint unsigned count, int unsigned hot_percent = 40,
                 int unsigned outside_percent = 3);
      this.model_ref = model_ref;
      this.left = count;
      this.hot_percent = hot_percent;
      this.outside_percent = outside_percent;
      this.small_percent = 40;
      this.recent_count = 0;
      this.recent_next = 0;
    endfunction

    // Small operands make the compares and saturations interesting
    function bit [31:0] operand();
      case ($urandom_range(3))
        0: return $urandom_range(3);
        1: return -$urandom_range(3);
        default: return $urandom;
      endcase
    endfunction

    virtual function bit next(output req_item_t item);
      int unsigned pick;
      int unsigned prog;
      longint unsigned size;
      if (left == 0) return 1'b0;
      left--;
      pick = $urandom_range(99);
      item.idle = 1'b0;
      item.at = -1;
      if (pick < hot_percent && recent_count != 0) begin
        item = recent[$urandom_range(recent_count - 1)];
        if ($urandom_range(3) == 0) item.index ^= longint'(1 << $urandom_range(2));
        if ($urandom_range(3) == 0) item.prog = $urandom_range(Programs - 1);
      end else begin
        prog = $urandom_range(Programs - 1);
        size = longint'(1) << model_ref.programs[prog].size_log2;
        item.prog = prog;
        if (pick < hot_percent + outside_percent) begin
          item.index = size + longint'($urandom_range(7));
        end else begin
          item.index = {$urandom, $urandom} % size;
        end
      end
      item.index &= (longint'(1) << IndexWidth) - 1;
      item.a = operand();
      item.b = operand();
      recent[recent_next] = item;
      recent_next = (recent_next + 1) % 8;
      if (recent_count < 8) recent_count++;
      return 1'b1;
    endfunction
  endclass

  // Region in the lane of its width, now and then anywhere or illegal
  function automatic ref_prog_t random_region_program(int unsigned big_percent = 10);
    int unsigned lane = Words / 5;
    bit [2:0] width = 3'($urandom_range(4));
    int unsigned entries_log2 = ref_entries_log2(width);
    int unsigned words_log2;
    int unsigned size_log2;
    int unsigned base;
    ref_prog_t prog;

    // Mostly small regions, so that requests meet
    if ($urandom_range(99) < big_percent) words_log2 = $urandom_range($clog2(lane) - 2);
    else words_log2 = $urandom_range(3);
    size_log2 = $urandom_range(words_log2 + entries_log2);
    if ($urandom_range(9) == 0) size_log2 = words_log2 + entries_log2;
    case ($urandom_range(9))
      0, 1, 2, 3: base = width * lane;
      4, 5: base = width * lane + $urandom_range(3);
      6, 7, 8: base = width * lane + $urandom_range(lane - (1 << words_log2));
      default: base = $urandom_range(Words - 1);
    endcase
    prog = prog_random(width, base, size_log2);

    // Illegal codes and disabled programs now and then
    case ($urandom_range(19))
      0: prog.alu[$urandom_range(3)].op = 4'($urandom_range(15, RefOpCodes));
      1: prog.cond[$urandom_range(1)].cmp = 3'($urandom_range(7, RefCmpCodes));
      2: prog.out_sel = 3'($urandom_range(7, RefOutCodes));
      3: prog.enable = 1'b0;
      4: prog.size_log2 = 5'($urandom_range(31, IndexWidth + 1));
      default: ;
    endcase
    return prog;
  endfunction

  // Same region, new action: an APPLY that moves nothing
  function automatic ref_prog_t same_region_program(int unsigned number);
    ref_prog_t old = model.programs[number];
    ref_prog_t prog = prog_random(old.width, old.base, old.size_log2);
    prog.enable = old.enable;
    return prog;
  endfunction

  // Word in an active region, or anywhere
  function automatic int unsigned random_word();
    int unsigned prog = $urandom_range(Programs - 1);
    if ($urandom_range(4) == 0 || !model.programs[prog].enable) return $urandom_range(Words - 1);
    return int'(model.programs[prog].base) +
        $urandom_range(int'(ref_region_words(model.programs[prog])) - 1);
  endfunction

  // One random register action under traffic
  task automatic random_register_action();
    logic [31:0] value;
    bit refused;
    int unsigned pick = $urandom_range(99);
    int unsigned word = random_word();
    int unsigned number = $urandom_range(Programs - 1);
    if (pick < 15) begin
      cpu_command($urandom_range(1) ? OpRead : OpReadClear, word, 0, 1, refused);
    end else if (pick < 30) begin
      cpu_command(OpWrite, word, {$urandom, $urandom}, 1, refused);
    end else if (pick < 38) begin
      cpu_command(OpFill, word, $urandom_range(1) ? 64'd0 : {$urandom, $urandom},
                  $urandom_range(3) == 0 ? $urandom_range(64) : $urandom_range(8, 1), refused);
    end else if (pick < 48) begin
      load_program(number, random_region_program());
    end else if (pick < 60) begin
      load_program(number, same_region_program(number));
    end else if (pick < 64) begin
      if (!model.status_busy(cycle) && !model.word_pending(cycle)) begin
        case ($urandom_range(5))
          0: apb_write(RegCpuWait, 0);
          1: apb_write(RegCpuWait, 1);
          2: apb_write(RegCpuWait, 2);
          3: apb_write(RegCpuWait, 16);
          4: apb_write(RegCpuWait, $urandom_range(40));
          default: apb_write(RegCpuWait, 255);
        endcase
      end
    end else if (pick < 72) begin
      apb_read(12'(RegRequests + 4 * $urandom_range(4)), value);
    end else if (pick < 78) begin
      apb_read(RegIntStatus, value);
      apb_write(RegIntStatus, $urandom);
      apb_write(RegIntEnable, $urandom);
    end else if (pick < 88) begin
      apb_read(RegStatus, value);
      apb_read($urandom_range(1) ? RegRdataLo : RegRdataHi, value);
    end else if (pick < 92) begin
      apb_read(12'(RegProgBase + ProgStride * number + 4 * $urandom_range(RefStageRegs - 1)),
               value);
    end else if (pick < 94) begin
      apb_write(12'(RegRequests + 4 * $urandom_range(4)), $urandom);
    end else begin
      apb_write(12'(RegStage + 4 * $urandom_range(RefStageRegs - 1)), $urandom);
    end
  endtask

  // Random programs, traffic and register actions
  task automatic run_random(longint unsigned requests, int unsigned gaps, int unsigned pause_max,
                            int unsigned withdraw = 0, int unsigned hot = 40);
    random_source generator;
    longint unsigned next_report = 5000;
    note($sformatf("random: %0d requests, %0d%% gaps, actions every 1 to %0d cycles", requests,
                   gaps, pause_max));
    for (int unsigned p = 0; p < Programs; p++) load_program(p, random_region_program());
    generator = new(model, requests, hot);
    gap_percent = gaps;
    withdraw_percent = withdraw;
    source = generator;
    while (generator.left != 0) begin
      wait_cycles($urandom_range(pause_max, 1));
      random_register_action();
      if (accepted_total >= next_report) begin
        note($sformatf("%0d requests accepted, %0d bubbles", accepted_total, bubbles_seen));
        next_report += 5000;
      end
    end
    source = null;
    gap_percent = 0;
    withdraw_percent = 0;
    finish_checks();
  endtask

  task automatic test_random_full();
    run_random(40000, 0, 40);
  endtask

  task automatic test_random_gaps();
    run_random(30000, 30, 30, 20);
  endtask

  // Commands and APPLYs packed close together
  task automatic test_random_dense();
    run_random(20000, 10, 6);
  endtask

  // A longer run with few actions, for rare meetings
  task automatic test_random_long();
    run_random(200000, 5, 120);
  endtask

  // Few entries, many meetings, commands without waiting
  task automatic test_random_hot();
    apb_write(RegCpuWait, 0);
    run_random(30000, 0, 8, 0, 85);
  endtask

  `TCMS_SALU_TEST("salu_random_full", test_random_full())
  `TCMS_SALU_TEST("salu_random_hot", test_random_hot())
  `TCMS_SALU_TEST("salu_random_long", test_random_long())
  `TCMS_SALU_TEST("salu_random_gaps", test_random_gaps())
  `TCMS_SALU_TEST("salu_random_dense", test_random_dense())

  // Endless requests on a few words of program 0
  class steady_source extends req_source;
    virtual function bit next(output req_item_t item);
      item.idle  = 1'b0;
      item.at    = -1;
      item.prog  = 0;
      item.index = $urandom_range(15);
      item.a     = $urandom;
      item.b     = $urandom;
      return 1'b1;
    endfunction
  endclass

  // Bubbles of every command kind and CPU_WAIT under full load, with gaps
  // just before the bubble and with the bubble inside an APPLY window
  task automatic test_bubbles();
    steady_source steady = new();
    bit [2:0] ops[4] = '{OpRead, OpWrite, OpReadClear, OpFill};
    int unsigned waits[5] = '{0, 1, 2, 5, 16};
    bit refused;
    longint access;
    ref_prog_t moved;

    load_program(0, prog_adder(RefWidth32, 0, 5));
    foreach (waits[w]) begin
      apb_write(RegCpuWait, waits[w]);
      foreach (ops[o]) begin
        note($sformatf("command %0d with CPU_WAIT %0d under full load", ops[o], waits[w]));
        source = steady;
        wait_cycles(4);
        cpu_command(ops[o], $urandom_range(15), {$urandom, $urandom}, $urandom_range(4, 1),
                    refused);
        cpu_wait_idle();

        // One idle cycle on the port just before the bubble is due
        source = null;
        wait_quiet();
        apb_write(RegCpuAddr, $urandom_range(15));
        apb_write(RegFillCount, 2);
        access = cycle + 4;
        for (longint k = access - 2; k < access + waits[w] + 6; k++) begin
          if (k == access + waits[w] && waits[w] != 0) req_queue.push_back(idle_item());
          else send(0, $urandom_range(15), $urandom, $urandom);
        end
        apb_write_status(RegCmd, {29'd0, ops[o]}, refused, access - 1);
        cpu_wait_idle();
        wait_quiet();
        check_counters($sformatf(" (command %0d, CPU_WAIT %0d)", ops[o], waits[w]));
      end
    end

    // Bubble due in the window of a region-moving APPLY
    note("bubble in an APPLY window");
    for (int signed offset = -1; offset <= 3; offset++) begin
      apb_write(RegCpuWait, 4);
      apb_write(RegCpuAddr, 20);
      moved = prog_adder(RefWidth32, (offset + 2) * 16, 5);
      stage_program(moved);
      source = steady;
      wait_cycles(3);
      access = cycle + 4;
      apb_write_status(RegCmd, {29'd0, OpRead}, refused, access - 1);
      apply_program(0, refused, access + 1 + 4 + offset - 1);
      cpu_wait_idle();
      source = null;
      check_counters($sformatf(" (bubble at offset %0d from the window)", offset));
    end
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_bubbles", test_bubbles())

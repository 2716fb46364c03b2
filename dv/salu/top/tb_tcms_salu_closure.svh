// Coverage closure tests

  // Whole-array fill and single-word commands under full load
  task automatic test_closure_whole_fill();
    region_source generator;
    bit refused;
    bit [63:0] data;
    int unsigned word;

    // Program 0 on 8-bit entries of words 0 to 63, program 1 on 64-bit words from 100
    load_program(0, prog_random(RefWidth8, 0, 9));
    load_program(1, prog_random(RefWidth64, 100, 5));
    generator = new(model, 0, 8 * Words, 512);
    source = generator;
    wait_cycles(10);

    // Fill every word at CPU_WAIT 0, so each word takes a bubble
    note($sformatf("fill of all %0d words at CPU_WAIT 0 under full load", Words));
    apb_write(RegCpuWait, 0);
    cpu_command(OpFill, 0, {$urandom, $urandom}, Words, refused);
    if (refused) fail("the whole-array fill was refused");
    while (model.status_busy(cycle)) wait_cycles(64);
    cpu_wait_idle();

    // Read, clear and write single words inside both regions
    note("single-word commands under full load");
    apb_write(RegCpuWait, 2);
    for (int unsigned k = 0; k < 24; k++) begin
      word = (k % 2 == 0) ? $urandom_range(63) : 100 + $urandom_range(31);
      case (k % 3)
        0: cpu_read(word, data, 1'b1);
        1: cpu_write(word, {$urandom, $urandom});
        default: cpu_read(word, data);
      endcase
    end

    source = null;
    check_counters(" (whole-array fill)");
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_closure_whole_fill", test_closure_whole_fill())

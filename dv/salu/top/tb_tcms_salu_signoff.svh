// Sign-off tests: clear after reset, counter wrap

  localparam int unsigned HoldCyclesMin = 200;
  localparam int unsigned HoldCyclesMax = 400;
  localparam int unsigned HoldRounds = 4;
  localparam int unsigned ClearEdges = (Words < 128) ? Words : 128;
  localparam bit [31:0] WrapStart = 32'hFFFF_FFFD;
  localparam bit [31:0] WrapBurstStart = 32'hFFFF_FFF0;
  localparam int unsigned WrapSteps = 5;
  localparam int unsigned WrapBurst = 100;
  localparam logic [11:0] CounterRegs[Counters] = '{
      RegRequests,
      RegRamReads,
      RegRamWrites,
      RegErrors,
      RegBubbles
  };

  // ------------------------------------------------------------------
  // Enables while reset is held, checked in every test
  // ------------------------------------------------------------------

  longint unsigned reset_edges = 0;
  longint unsigned reset_enable_events = 0;
  longint unsigned enables_last = 0;
  longint unsigned levels_last = 0;
  bit              reset_at_edge = 1'b0;

  always @(posedge clk) reset_at_edge = rst_n !== 1'b1;

  // Compare the probe's counts at each falling edge, by which every count of
  // the rising edge before it has been made
  always @(negedge clk) begin : reset_enable_monitor
    longint unsigned enables;
    longint unsigned levels;
    enables = tcms_salu_enable_probe_pkg::all_enables();
    levels  = tcms_salu_enable_probe_pkg::all_levels();
    if (reset_at_edge) begin
      reset_edges++;
      if (enables != enables_last || levels != levels_last) begin
        reset_enable_events += (enables - enables_last) + (levels - levels_last);
        fail($sformatf(
             "enable seen with rst_ni low: %0d on the wrappers' clocks, %0d on the free clock (%s)",
             enables - enables_last,
             levels - levels_last,
             tcms_salu_enable_probe_pkg::summary()
             ));
      end
    end
    enables_last = enables;
    levels_last  = levels;
  end

  // ------------------------------------------------------------------
  // Reset held with the clock running
  // ------------------------------------------------------------------

  // Check one held reset and the clear after it
  task automatic hold_check(string label, longint unsigned edges_before,
                            longint unsigned clears_before, int unsigned hold);
    longint unsigned edges = reset_edges - edges_before;
    longint unsigned clears = tcms_salu_enable_probe_pkg::ram_clears - clears_before;
    note($sformatf("%s: %0d edges in reset, %0d enables in reset, %0d clear edges after it", label,
                   edges, reset_enable_events, clears));
    if (edges < hold) fail($sformatf("%s: %0d edges in reset, expected %0d", label, edges, hold));
    check_equal({label, ": clear edges"}, clears, ClearEdges * tcms_salu_enable_probe_pkg::ram_probes);
    check_equal({label, ": enables in reset"}, reset_enable_events, 0);
  endtask

  // Hold reset with requests waiting and APB transfers on the port
  task automatic hold_reset(int unsigned hold, bit early);
    longint unsigned edges_before = reset_edges;
    longint unsigned clears_before;
    logic [31:0] value;
    if (early) begin
      @(posedge clk);
      #(HalfPeriod / 4);
      rst_n = 1'b0;
      @(negedge clk);
    end else begin
      if (!at_negedge()) @(negedge clk);
      rst_n = 1'b0;
    end
    apb_lock.get();

    // Drive random transfers, which a stage in reset must ignore
    for (int unsigned k = 0; k < hold; k++) begin
      psel    = $urandom_range(1);
      penable = psel && $urandom_range(1);
      pwrite  = $urandom_range(1);
      paddr   = $urandom_range(1) ? RegCmd : 12'($urandom_range('h50));
      pwdata  = $urandom;
      @(negedge clk);
    end
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    apb_lock.put();

    // Release with a STATUS read set up in the same cycle, then wait for the clear
    clears_before = tcms_salu_enable_probe_pkg::ram_clears;
    rst_n = 1'b1;
    apb_read(RegStatus, value, cycle);
    wait_ready();
    hold_check($sformatf("reset held %0d cycles", hold), edges_before, clears_before, hold);
  endtask

  task automatic test_reset_hold();
    region_source generator;
    bit refused;
    logic [31:0] value;
    check_equal("reset hold: test_en_i", test_en, 0);
    if (tcms_salu_enable_probe_pkg::ram_probes == 0) fail("reset hold: no RAM wrapper probe bound");
    if (tcms_salu_enable_probe_pkg::pipe_probes == 0)
      fail("reset hold: no pipeline register probe bound");
    if (tcms_salu_enable_probe_pkg::gate_probes == 0)
      fail("reset hold: no clock gate probe bound");

    // Reset at the start, from the random start state
    if (start_reset_cycles < HoldCyclesMin) begin
      fail($sformatf("reset hold: start reset of %0d cycles, run with +start_reset=%0d or more",
                     start_reset_cycles, HoldCyclesMin));
    end
    hold_check("reset at the start", 0, 0, start_reset_cycles);
    check_array();

    // Resets in mid-test over a written array, traffic and a fill
    for (int unsigned round = 0; round < HoldRounds; round++) begin
      int unsigned hold = $urandom_range(HoldCyclesMax, HoldCyclesMin);
      load_program(0, prog_adder(RefWidth32, 0, 8));
      load_program(1, prog_adder(RefWidth16, 256, 9));
      apb_write(RegIntEnable, 4'hF);
      cpu_fill(0, Words, {$urandom | 32'h1, $urandom});
      generator = new(model, 0, 2000, 512);
      source = generator;
      wait_cycles(20);
      apb_write(RegCpuWait, round % 2 == 0 ? 0 : 8);
      cpu_command(OpFill, 300 + round, {$urandom, $urandom}, 64, refused);
      wait_cycles($urandom_range(12));
      source = null;

      // Requests stay on the port through the reset
      req_queue.delete();
      for (int unsigned i = 0; i < 8; i++) send($urandom_range(1), $urandom_range(63), 1, 1);
      note($sformatf("round %0d: reset held %0d cycles, asserted %s", round, hold,
                     round % 2 == 0 ? "mid-cycle" : "after an edge"));
      hold_reset(hold, round % 2 == 1);
      wait_quiet();
      apb_read(RegStatus, value);
      read_all_registers();
      check_counters($sformatf(" after reset round %0d", round));
      check_array();
    end
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_reset_hold", test_reset_hold())

  // ------------------------------------------------------------------
  // Counter wrap
  // ------------------------------------------------------------------

  bit [31:0] counter_deposit;

  // Preset a counter in the stage and in the model, with nothing due
  task automatic counter_preset(int unsigned counter, bit [31:0] value);
    wait_quiet();
    counter_deposit = value;
    if (!model.counters[counter].exact()) begin
      fail($sformatf("counter %0d has events due at its preset", counter));
    end
`ifdef TCMS_SALU_NETLIST
    fail("counter preset needs the counter register, which a netlist does not have");
`else
    // Reaching the wrap by events would take 2^32 of them, so deposit the count
    case (counter)
      CountRequests: begin
        force u_dut.u_regs.count_q[CountRequests] = counter_deposit;
        #(HalfPeriod / 4) release u_dut.u_regs.count_q[CountRequests];
      end
      CountReads: begin
        force u_dut.u_regs.count_q[CountReads] = counter_deposit;
        #(HalfPeriod / 4) release u_dut.u_regs.count_q[CountReads];
      end
      CountWrites: begin
        force u_dut.u_regs.count_q[CountWrites] = counter_deposit;
        #(HalfPeriod / 4) release u_dut.u_regs.count_q[CountWrites];
      end
      CountErrors: begin
        force u_dut.u_regs.count_q[CountErrors] = counter_deposit;
        #(HalfPeriod / 4) release u_dut.u_regs.count_q[CountErrors];
      end
      default: begin
        force u_dut.u_regs.count_q[CountBubbles] = counter_deposit;
        #(HalfPeriod / 4) release u_dut.u_regs.count_q[CountBubbles];
      end
    endcase
`endif
    model.counters[counter].certain  = value;
    model.counters[counter].possible = value;
  endtask

  // One event of a counter, alternating between its sources
  task automatic counter_event(int unsigned counter, int unsigned step);
    bit [63:0] data;
    int unsigned word = 16 * (step % 32);
    case (counter)
      CountRequests: send(0, word, 1, 0);
      CountErrors: send(2, 0, 1, 0);
      CountReads: begin
        if (step % 2 == 0) cpu_read(word, data);
        else send(0, word, 1, 0);
      end
      CountWrites: begin
        if (step % 2 == 0) cpu_write(word, {$urandom, $urandom});
        else send(0, word, 1, 0);
      end
      default: cpu_read(word, data);
    endcase
    wait_quiet();
  endtask

  // Read a counter when quiet, so that the model's count is exact
  task automatic counter_read(int unsigned counter, string label);
    logic [31:0] value;
    bit [31:0] expected;
    wait_quiet();
    expected = 32'(model.counters[counter].certain);
    apb_read(CounterRegs[counter], value);
    note($sformatf("counter 0x%03h %s: 0x%08h", CounterRegs[counter], label, value));
    check_equal($sformatf("counter 0x%03h %s", CounterRegs[counter], label), value, expected);
  endtask

  // The model's count must show exactly the events the test made
  function automatic void wrap_check(int unsigned counter, bit [31:0] start, int unsigned events);
    bit [31:0] reached = 32'(model.counters[counter].certain);
    if (reached != start + events) begin
      fail($sformatf("counter 0x%03h: model at 0x%08h after %0d events from 0x%08h",
                     CounterRegs[counter], reached, events, start));
    end
  endfunction

  task automatic counter_wrap(int unsigned counter);

    // Single events across the wrap
    counter_preset(counter, WrapStart);
    counter_read(counter, "at the preset");
    for (int unsigned step = 0; step < WrapSteps; step++) begin
      counter_event(counter, step);
      counter_read(counter, $sformatf("after event %0d", step + 1));
    end
    wrap_check(counter, WrapStart, WrapSteps);

    // Clear by write after the wrap
    apb_write(CounterRegs[counter], $urandom);
    counter_read(counter, "after the clear");
    counter_event(counter, WrapSteps);
    counter_read(counter, "one event after the clear");
    wrap_check(counter, 0, 1);
  endtask

  task automatic test_counter_wrap();
    load_program(0, prog_adder(RefWidth64, 0, 9));
    apb_write(RegCpuWait, 0);
    for (int unsigned counter = 0; counter < Counters; counter++) begin
      note($sformatf("counter 0x%03h across its wrap", CounterRegs[counter]));
      counter_wrap(counter);
    end

    // Requests and errors at full rate across the wrap
    counter_preset(CountRequests, WrapBurstStart);
    counter_preset(CountErrors, WrapBurstStart);
    for (int unsigned i = 0; i < WrapBurst; i++) send(i % 4 == 0 ? 2 : 0, 16 * (i % 32), 1, 0);
    counter_read(CountRequests, "after a burst");
    counter_read(CountErrors, "after a burst");
    wrap_check(CountRequests, WrapBurstStart, WrapBurst);
    wrap_check(CountErrors, WrapBurstStart, WrapBurst / 4);
    read_all_registers();
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_counter_wrap", test_counter_wrap())

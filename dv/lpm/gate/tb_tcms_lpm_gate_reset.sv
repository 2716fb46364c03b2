// LPM lookup reset check from unknown state

module tb_tcms_lpm_gate_reset;

  import tcms_lpm_cfg_pkg::*;

  localparam int unsigned LengthBits = $clog2(KeyWidth + 1);
  localparam int unsigned Latency = 8;
  localparam real HalfPeriod = 1.25;
  localparam real AssertSkew = 0.7;
  localparam real ReleaseSkew = 0.01;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned LongResetCycles = 256;
  localparam int unsigned WatchCycles = 300;
  localparam int unsigned CounterCount = 9;
  localparam int unsigned ErrorsShown = 10;

  // Register map and reset values of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegParams = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegIntStatus = 12'h010;
  localparam logic [11:0] RegIntEnable = 12'h014;
  localparam logic [11:0] RegUpdateWait = 12'h018;
  localparam logic [11:0] RegKeyLo = 12'h020;
  localparam logic [11:0] RegResult = 12'h030;
  localparam logic [11:0] RegRoutes = 12'h034;
  localparam logic [11:0] RegCounters = 12'h040;
  localparam logic [11:0] RegLookups = 12'h040;
  localparam logic [11:0] RegMisses = 12'h048;
  localparam logic [11:0] RegRange = 12'h100;
  localparam logic [11:0] RegNodes = 12'h200;
  localparam logic [11:0] RegSegmentNodes = 12'h300;
  localparam logic [31:0] IdValue = 32'h4C50_4D00;
  localparam logic [31:0] ParamsValue = {
    3'd0, 5'(Segments), 3'(DirectLevels), 5'(Levels), 3'd0, 5'(Latency), 8'(KeyWidth)
  };
  localparam logic [31:0] UpdateWaitValue = 32'd16;
  localparam logic [31:0] StatusReady = 32'h1;
  localparam logic [2:0] OpInsert = 3'd1;

  // Clock and reset. Reset starts unknown and falls before the first edge,
  // so no assertion of the RTL sees a clock edge outside reset.
  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  // Inputs, idle unless a step drives them
  logic                    test_en = 1'b0;
  logic                    lkp_valid = 1'b0;
  logic [    KeyWidth-1:0] lkp_key = '0;
  logic [            11:0] paddr = '0;
  logic                    psel = 1'b0;
  logic                    penable = 1'b0;
  logic                    pwrite = 1'b0;
  logic [            31:0] pwdata = '0;
  logic [             3:0] pstrb = '0;
  logic [             2:0] pprot = '0;

  // Outputs
  logic                    lkp_ready;
  logic                    rsp_valid;
  logic                    rsp_hit;
  logic                    rsp_default;
  logic [  LengthBits-1:0] rsp_length;
  logic [NextHopWidth-1:0] rsp_next_hop;
  logic [            31:0] prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    irq;

  `include "tb_tcms_lpm_top_dut.svh"

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned unknown_cycles[string];
  int unsigned watched_cycles = 0;

  // Probes on every tile and clock gate, which count their enables at clock
  // edges while rst_n is low
  int unsigned reset_edges = 0;

  bind fakeregfile_128x64 tcms_gate_reset_tile_probe u_reset_probe (
      .clk_i     (tb_tcms_lpm_gate_reset.clk),
      .rst_ni    (tb_tcms_lpm_gate_reset.rst_n),
      .read_en_i (ren_in),
      .write_en_i(wen_in)
  );

  bind ICGx1_ASAP7_75t_R tcms_gate_reset_gate_probe u_reset_probe (
      .clk_i   (tb_tcms_lpm_gate_reset.clk),
      .rst_ni  (tb_tcms_lpm_gate_reset.rst_n),
      .enable_i(ENA)
  );

  // Report the first failures in full and count the rest
  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // Count the edges in reset
  always @(posedge clk) begin
    if ($sampled(rst_n) === 1'b0) reset_edges++;
  end

  // Every control output of the top, by name
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(lkp_ready)) names = {names, " lkp_ready_o"};
    if ($isunknown(rsp_valid)) names = {names, " rsp_valid_o"};
    if ($isunknown(pready)) names = {names, " pready_o"};
    if ($isunknown(pslverr)) names = {names, " pslverr_o"};
    if ($isunknown(irq)) names = {names, " irq_o"};
    return names;
  endfunction

  // Outputs that the specification holds low while rst_ni is low
  function automatic string high_in_reset();
    string names;
    names = "";
    if (lkp_ready !== 1'b0) names = {names, " lkp_ready_o"};
    if (rsp_valid !== 1'b0) names = {names, " rsp_valid_o"};
    if (pready !== 1'b0) names = {names, " pready_o"};
    if (pslverr !== 1'b0) names = {names, " pslverr_o"};
    if (irq !== 1'b0) names = {names, " irq_o"};
    return names;
  endfunction

  // Check one idle cycle after reset, cycle after - 1 of the specification
  function automatic void check_idle_cycle(int unsigned after);
    string names;
    names = unknown_controls();
    if (names != "") begin
      fail($sformatf("unknown after reset:%s", names));
      unknown_cycles[names]++;
    end
    if (after >= 2 && pready !== 1'b1) fail("pready_o not high from cycle 1 after reset");
    if (rsp_valid !== 1'b0) fail("rsp_valid_o high with no lookup");
    if (pslverr !== 1'b0) fail("pslverr_o high outside an access");
    if (irq !== 1'b0) fail("irq_o high with INT_ENABLE at its reset value");
    if (prdata !== '0) fail($sformatf("prdata_o is %h outside a read", prdata));
  endfunction

  // Read one register with no wait state, set up in the middle of a cycle.
  // Sample late in the access phase, where a read answered from a register
  // and one answered through logic both show their data.
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    psel   = 1'b1;
    paddr  = addr;
    pwrite = 1'b0;
    @(negedge clk);
    cycle++;
    penable = 1'b1;
    #(HalfPeriod / 2);
    data = prdata;
    if (unknown_controls() != "") fail($sformatf("unknown in a read:%s", unknown_controls()));
    if (pready !== 1'b1) fail($sformatf("no pready_o in the read of 0x%03h", addr));
    if (pslverr !== 1'b0) fail($sformatf("pslverr_o in the read of 0x%03h", addr));
    @(negedge clk);
    cycle++;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Read one register and compare it with its expected value
  task automatic expect_register(string name, logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected) fail($sformatf("%s reads %h, expected %h", name, data, expected));
  endtask

  // Every register against its reset value, with empty tables
  task automatic check_registers(string when);
    int unsigned errors_before;
    logic [31:0] range_value;
    errors_before = errors;
    expect_register("ID", RegId, IdValue);
    expect_register("PARAMS", RegParams, ParamsValue);
    expect_register("STATUS", RegStatus, StatusReady);
    expect_register("INT_STATUS", RegIntStatus, '0);
    expect_register("INT_ENABLE", RegIntEnable, '0);
    expect_register("UPDATE_WAIT", RegUpdateWait, UpdateWaitValue);
    expect_register("CMD_KEY_LO", RegKeyLo, '0);
    expect_register("RESULT", RegResult, '0);
    expect_register("ROUTES", RegRoutes, '0);
    for (int unsigned k = 0; k < CounterCount; k++) begin
      expect_register($sformatf("counter %0d", k), 12'(RegCounters + 4 * k), '0);
    end
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      if (j - DirectLevels < Segments) range_value = {19'd0, 5'd1, 3'd0, 5'(j - DirectLevels)};
      else range_value = '0;
      expect_register($sformatf("RANGE_%0d", j), 12'(RegRange + 4 * j), range_value);
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      expect_register($sformatf("NODES_%0d", j), 12'(RegNodes + 4 * j), '0);
    end
    for (int unsigned s = 0; s < Segments; s++) begin
      expect_register($sformatf("SEGMENT_NODES_%0d", s), 12'(RegSegmentNodes + 4 * s), '0);
    end
    $display("reset check: registers %s: %0d mismatches", when, errors - errors_before);
  endtask

  // One lookup into the cleared tables, which must miss
  task automatic miss_lookup();
    int unsigned waited;
    lkp_valid = 1'b1;
    lkp_key = KeyWidth'({$urandom, $urandom});
    waited = 0;
    while (lkp_ready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      cycle++;
      waited++;
    end
    @(negedge clk);
    cycle++;
    lkp_valid = 1'b0;
    for (int unsigned k = 1; k < Latency; k++) begin
      if (rsp_valid !== 1'b0) begin
        fail($sformatf("rsp_valid_o is %b %0d cycles after acceptance", rsp_valid, k));
      end
      @(negedge clk);
      cycle++;
    end
    if (rsp_valid !== 1'b1) fail("no response to the lookup");
    if ({rsp_hit, rsp_default, rsp_length, rsp_next_hop} !== '0) begin
      fail($sformatf(
           "response hit %b default %b length %0d next hop %h, expected a miss",
           rsp_hit,
           rsp_default,
           rsp_length,
           rsp_next_hop
           ));
    end
    @(negedge clk);
    cycle++;
    if (rsp_valid !== 1'b0) fail("rsp_valid_o high for more than one cycle");
    expect_register("LOOKUPS", RegLookups, 32'd1);
    expect_register("MISSES", RegMisses, 32'd1);
    $display("reset check: a lookup into the cleared tables missed");
  endtask

  // Lookups and register writes on every cycle, also while rst_ni is low
  bit traffic_on = 1'b0;
  int unsigned traffic_lookups = 0;
  int unsigned traffic_writes = 0;

  // Count what the block took of the traffic
  always @(posedge clk) begin
    if (traffic_on && $sampled(rst_n) === 1'b1) begin
      if ($sampled(lkp_valid && lkp_ready) === 1'b1) traffic_lookups++;
      if ($sampled(psel && penable && pwrite && pready) === 1'b1) traffic_writes++;
    end
  end

  always @(negedge clk) begin : traffic
    int unsigned target;
    if (traffic_on) begin
      lkp_valid = 1'b1;
      lkp_key   = KeyWidth'({$urandom, $urandom});

      // Alternate setup and access phases of back-to-back writes
      if (psel && !penable) begin
        penable = 1'b1;
      end else begin
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        target = $urandom_range(3);
        case (target)
          0: paddr = RegCmd;
          1: paddr = RegIntEnable;
          2: paddr = 12'(RegRange + 4 * $urandom_range(Levels - 1, DirectLevels));
          default: paddr = 12'(RegCounters + 4 * $urandom_range(CounterCount - 1));
        endcase
        pwdata = (paddr == RegCmd) ? 32'(OpInsert) : $urandom;
      end
    end
  end

  // Hold reset low with the clock running and check the outputs on the way
  task automatic hold_reset(int unsigned cycles);
    string names;
    #(AssertSkew);
    rst_n = 1'b0;
    $display("reset check: rst_ni low for %0d cycles", cycles);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      names = high_in_reset();
      if (names != "") fail($sformatf("not low in reset:%s", names));
    end

    // Stop the traffic, then release reset right after an edge
    traffic_on = 1'b0;
    lkp_valid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    @(posedge clk);
    #(ReleaseSkew);
    rst_n = 1'b1;
  endtask

  // Check idle cycles after the release and the rise of lkp_ready_o at R + 1
  task automatic watch_idle();
    int unsigned ready_after;
    $display("reset check: rst_ni released, watching %0d idle cycles", WatchCycles);
    ready_after = 0;
    for (int unsigned after = 1; after <= WatchCycles; after++) begin
      @(negedge clk);
      cycle++;
      watched_cycles++;
      check_idle_cycle(after);
      if (ready_after == 0 && lkp_ready === 1'b1) ready_after = after;
      else if (ready_after != 0 && lkp_ready !== 1'b1) begin
        fail("lkp_ready_o fell with nothing to lower it");
      end
    end
    $display("reset check: lkp_ready_o rose in cycle %0d after the release", ready_after - 1);
    if (ready_after != ClearRows + 2) begin
      fail($sformatf(
           "lkp_ready_o rose in cycle %0d after the release, expected %0d",
           ready_after - 1,
           ClearRows + 1
           ));
    end
    $display("reset check: unknown response data bits: hit %0d, default %0d, length %0d, hop %0d",
             $countbits(rsp_hit, 1'bx, 1'bz), $countbits(rsp_default, 1'bx, 1'bz),
             $countbits(rsp_length, 1'bx, 1'bz), $countbits(rsp_next_hop, 1'bx, 1'bz));
  endtask

  initial begin
    string names;

    // Reset from unknown, with every register unknown
    hold_reset(ResetCycles);
    watch_idle();
    check_registers("after the reset from unknown");
    miss_lookup();

    // Hold a long reset that meets lookups and register writes
    $display("reset check: lookups and register writes from 16 cycles before the reset");
    @(negedge clk);
    cycle++;
    traffic_on = 1'b1;
    repeat (16) begin
      @(negedge clk);
      cycle++;
    end
    hold_reset(LongResetCycles);
    $display("reset check: %0d lookups and %0d register writes taken before the reset",
             traffic_lookups, traffic_writes);
    if (traffic_lookups == 0 || traffic_writes == 0) fail("the traffic before reset was not taken");
    watch_idle();
    check_registers("after the reset under traffic");

    // Check that the probes were bound and saw no enable in reset
    $display("reset check: %0d clock edges in reset, probes on %0d tiles and %0d clock gates",
             reset_edges, tcms_gate_reset_pkg::tiles, tcms_gate_reset_pkg::clock_gates);
    errors += tcms_gate_reset_pkg::failures;
    if (tcms_gate_reset_pkg::tiles == 0) fail("no register-file tile probe was bound");
    if (tcms_gate_reset_pkg::clock_gates == 0) fail("no clock-gate probe was bound");
    if (reset_edges < ResetCycles + LongResetCycles) begin
      fail($sformatf("only %0d clock edges in reset", reset_edges));
    end
    foreach (tcms_gate_reset_pkg::reset_enables[names]) begin
      $display("reset check: %s at an edge in reset: %0d times", names,
               tcms_gate_reset_pkg::reset_enables[names]);
    end

    foreach (unknown_cycles[names]) begin
      $display("reset check: unknown after reset:%s in %0d of %0d cycles", names,
               unknown_cycles[names], watched_cycles);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1, "reset check failed");
  end

endmodule

// Reset from unknown state

module tb_tcms_gate_reset;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned Lanes = NumLanes;
  localparam real HalfPeriod = 1.25;
  localparam real Period = 2.5;
  localparam real AssertSkew = 0.7;
  localparam real ReleaseSkew = 0.01;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned LongResetCycles = 256;
  localparam int unsigned WatchCycles = 400;
  localparam int unsigned ClearLimit = 2000;
  localparam int unsigned ErrorsShown = 10;

  // Register map and reset values of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [31:0] IdValue = 32'h5443_4D53;
  localparam int unsigned StatusClearing = 0;
  localparam int unsigned StatusIdle = 6;

  // Fixed AXI4 fields of the interface specification
  localparam logic [3:0] AwIdValue = 4'd0;
  localparam logic [7:0] AwLenValue = 8'd15;
  localparam logic [2:0] AwSizeValue = 3'd4;
  localparam logic [1:0] AwBurstValue = 2'd1;
  localparam logic [3:0] AwCacheValue = 4'd2;
  localparam logic [2:0] AwProtValue = 3'd0;

  // Clock and reset. Reset starts unknown and falls before the first edge,
  // so no assertion of the RTL sees a clock edge outside reset.
  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  // Inputs, idle throughout
  logic [         Lanes-1:0]                  s_tvalid = '0;
  logic [         Lanes-1:0][          127:0] s_tdata = '0;
  logic [         Lanes-1:0][WeightWidth-1:0] s_tuser = '0;
  logic                                       m_tready = 1'b0;
  logic                                       awready = 1'b0;
  logic                                       wready = 1'b0;
  logic [    AxiIdWidth-1:0]                  bid = '0;
  logic [               1:0]                  bresp = '0;
  logic                                       bvalid = 1'b0;
  logic [  ApbAddrWidth-1:0]                  paddr = '0;
  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic [              31:0]                  pwdata = '0;
  logic [               3:0]                  pstrb = '0;
  logic [               2:0]                  pprot = '0;
  logic                                       epoch_tick = 1'b0;
  logic                                       test_en = 1'b0;

  // Outputs
  logic [         Lanes-1:0]                  s_tready;
  logic                                       m_tvalid;
  logic [   ReportWidth-1:0]                  m_tdata;
  logic [    AxiIdWidth-1:0]                  awid;
  logic [  AxiAddrWidth-1:0]                  awaddr;
  logic [               7:0]                  awlen;
  logic [               2:0]                  awsize;
  logic [               1:0]                  awburst;
  logic [               3:0]                  awcache;
  logic [               2:0]                  awprot;
  logic                                       awvalid;
  logic [  AxiDataWidth-1:0]                  wdata;
  logic [AxiDataWidth/8-1:0]                  wstrb;
  logic                                       wlast;
  logic                                       wvalid;
  logic                                       bready;
  logic [              31:0]                  prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic                                       irq;

  `include "tb_tcms_top_dut.svh"

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned unknown_cycles[string];
  int unsigned watched_cycles = 0;

  // Probes on every tile and clock gate, which count their enables at clock
  // edges while rst_n is low
  int unsigned reset_edges = 0;

  bind fakeregfile_128x64 tcms_gate_reset_tile_probe u_reset_probe (
      .clk_i     (tb_tcms_gate_reset.clk),
      .rst_ni    (tb_tcms_gate_reset.rst_n),
      .read_en_i (ren_in),
      .write_en_i(wen_in)
  );

  bind ICGx1_ASAP7_75t_R tcms_gate_reset_gate_probe u_reset_probe (
      .clk_i   (tb_tcms_gate_reset.clk),
      .rst_ni  (tb_tcms_gate_reset.rst_n),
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
    if ($isunknown(s_tready)) names = {names, " s_axis_tready_o"};
    if ($isunknown(m_tvalid)) names = {names, " m_axis_tvalid_o"};
    if ($isunknown(awvalid)) names = {names, " m_axi_awvalid_o"};
    if ($isunknown(wvalid)) names = {names, " m_axi_wvalid_o"};
    if ($isunknown(wlast)) names = {names, " m_axi_wlast_o"};
    if ($isunknown(bready)) names = {names, " m_axi_bready_o"};
    if ($isunknown(pready)) names = {names, " pready_o"};
    if ($isunknown(pslverr)) names = {names, " pslverr_o"};
    if ($isunknown(irq)) names = {names, " irq_o"};
    return names;
  endfunction

  // Outputs that the specification holds low while rst_ni is low
  function automatic string high_in_reset();
    string names;
    names = "";
    if (s_tready !== '0) names = {names, " s_axis_tready_o"};
    if (m_tvalid !== 1'b0) names = {names, " m_axis_tvalid_o"};
    if (awvalid !== 1'b0) names = {names, " m_axi_awvalid_o"};
    if (wvalid !== 1'b0) names = {names, " m_axi_wvalid_o"};
    if (bready !== 1'b0) names = {names, " m_axi_bready_o"};
    if (pready !== 1'b0) names = {names, " pready_o"};
    if (pslverr !== 1'b0) names = {names, " pslverr_o"};
    if (irq !== 1'b0) names = {names, " irq_o"};
    return names;
  endfunction

  // Check the outputs of one idle cycle after reset
  function automatic void check_idle_cycle(int unsigned after);
    string names;
    names = unknown_controls();
    if (names != "") begin
      fail($sformatf("unknown after reset:%s", names));
      unknown_cycles[names]++;
    end
    if (s_tready !== '0) fail("s_axis_tready_o not low while CTRL.ENABLE is 0");
    if (after >= 2 && pready !== 1'b1) fail("pready_o not high from the second cycle after reset");
    if (!(psel && penable && !pwrite) && prdata !== '0) begin
      fail($sformatf("prdata_o is %h outside a read", prdata));
    end
    if ({awid, awlen, awsize, awburst, awcache, awprot} !==
        {AwIdValue, AwLenValue, AwSizeValue, AwBurstValue, AwCacheValue, AwProtValue}) begin
      fail("a fixed write address field differs from its value");
    end
    if (wstrb !== '1) fail("m_axi_wstrb_o not all ones");
  endfunction

  // Read one register with no wait state, checking outputs on the way
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    psel   <= 1'b1;
    paddr  <= addr;
    pwrite <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(negedge clk);
    cycle++;
    if (unknown_controls() != "") fail($sformatf("unknown in a read:%s", unknown_controls()));
    @(posedge clk);
    data = prdata;
    if (pready !== 1'b1) fail($sformatf("no pready_o in the read of 0x%03h", addr));
    if (pslverr !== 1'b0) fail($sformatf("pslverr_o in the read of 0x%03h", addr));
    psel <= 1'b0;
    penable <= 1'b0;
    @(negedge clk);
    cycle++;
    if (unknown_controls() != "") fail($sformatf("unknown in a read:%s", unknown_controls()));
  endtask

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

    // Release reset right after an edge, as the integrator does
    @(posedge clk);
    #(ReleaseSkew);
    rst_n = 1'b1;
  endtask

  // Check the outputs of idle cycles after the release
  task automatic watch_idle();
    $display("reset check: rst_ni released, watching %0d idle cycles", WatchCycles);
    for (int unsigned after = 1; after <= WatchCycles; after++) begin
      @(negedge clk);
      cycle++;
      watched_cycles++;
      check_idle_cycle(after);
    end
  endtask

  // Wait for the memory clear to end and check the status after it
  task automatic await_clear();
    logic [31:0] data;
    int unsigned waited;
    waited = 0;
    do begin
      apb_read(RegStatus, data);
      waited++;
    end while (data[StatusClearing] === 1'b1 && waited < ClearLimit);
    if (data[StatusClearing] !== 1'b0) fail($sformatf("STATUS.CLEARING did not fall (%h)", data));
    if (data[StatusIdle] !== 1'b1)
      fail($sformatf("STATUS.IDLE not set after the clear (%h)", data));
    $display("reset check: STATUS %h after the clear", data);
  endtask

  initial begin
    logic [31:0] data;
    string names;

    // Reset from unknown, with every register unknown
    hold_reset(ResetCycles);
    watch_idle();
    $display("reset check: unknown data output bits: report %0d, write address %0d, write data %0d",
             $countbits(m_tdata, 1'bx, 1'bz), $countbits(awaddr, 1'bx, 1'bz),
             $countbits(wdata, 1'bx, 1'bz));

    // Read the block identifier and wait for the clear to end
    apb_read(RegId, data);
    if (data !== IdValue) fail($sformatf("ID reads %h, expected %h", data, IdValue));
    await_clear();

    // Hold a long reset from the idle state, then clear again
    @(negedge clk);
    hold_reset(LongResetCycles);
    watch_idle();
    await_clear();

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

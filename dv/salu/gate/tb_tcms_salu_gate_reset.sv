// Stage reset check from unknown state

module tb_tcms_salu_gate_reset;

  import tcms_salu_cfg_pkg::*;

  localparam int unsigned IndexWidth = $clog2(Words) + 6;
  localparam int unsigned Latency = 6;
  localparam real HalfPeriod = 1.25;
  localparam real AssertSkew = 0.7;
  localparam real ReleaseSkew = 0.01;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WatchCycles = 300;
  localparam int unsigned ClearMin = 128;
  localparam int unsigned ClearMax = 160;
  localparam int unsigned ErrorsShown = 10;

  // Register map and reset values of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegParams = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegRequests = 12'h040;
  localparam logic [11:0] RegErrors = 12'h04C;
  localparam logic [31:0] IdValue = 32'h5341_4C55;
  localparam logic [31:0] ParamsValue = {
    4'd0, 4'(Programs), 4'd0, 4'(Latency), 3'd0, 5'(IndexWidth), 3'd0, 5'($clog2(Words))
  };

  // Clock and reset. Reset starts unknown and falls before the first edge,
  // so no assertion of the RTL sees a clock edge outside reset.
  logic clk = 1'b0;
  logic rst_n;

  always #(HalfPeriod) clk = ~clk;

  // Inputs, idle unless a step drives them
  logic                  test_en = 1'b0;
  logic                  req_valid = 1'b0;
  logic [IndexWidth-1:0] req_index = '0;
  logic [           2:0] req_prog = '0;
  logic [          31:0] req_a = '0;
  logic [          31:0] req_b = '0;
  logic [          11:0] paddr = '0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;

  // Outputs
  logic                  req_ready;
  logic                  rsp_valid;
  logic [          31:0] rsp_result;
  logic [           3:0] rsp_pred;
  logic                  rsp_error;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  tcms_salu_top u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .test_en_i   (test_en),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_index_i (req_index),
      .req_prog_i  (req_prog),
      .req_a_i     (req_a),
      .req_b_i     (req_b),
      .rsp_valid_o (rsp_valid),
      .rsp_result_o(rsp_result),
      .rsp_pred_o  (rsp_pred),
      .rsp_error_o (rsp_error),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );

  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned unknown_cycles[string];

  // Report the first failures in full and count the rest
  function automatic void fail(string text);
    errors++;
    if (errors <= ErrorsShown) $error("cycle %0d: %s", cycle, text);
  endfunction

  // Every control output of the top, by name
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(req_ready)) names = {names, " req_ready_o"};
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
    if (req_ready !== 1'b0) names = {names, " req_ready_o"};
    if (rsp_valid !== 1'b0) names = {names, " rsp_valid_o"};
    if (pready !== 1'b0) names = {names, " pready_o"};
    if (pslverr !== 1'b0) names = {names, " pslverr_o"};
    if (irq !== 1'b0) names = {names, " irq_o"};
    return names;
  endfunction

  // Check one idle cycle after reset
  function automatic void check_idle_cycle(int unsigned after);
    string names;
    names = unknown_controls();
    if (names != "") begin
      fail($sformatf("unknown after reset:%s", names));
      unknown_cycles[names]++;
    end
    if (after >= 2 && pready !== 1'b1) fail("pready_o not high from the second cycle after reset");
    if (rsp_valid !== 1'b0) fail("rsp_valid_o high with no request");
    if (pslverr !== 1'b0) fail("pslverr_o high outside an access");
    if (irq !== 1'b0) fail("irq_o high with INT_ENABLE at its reset value");
    if (prdata !== '0) fail($sformatf("prdata_o is %h outside a read", prdata));
  endfunction

  // Read one register with no wait state, set up in the middle of a cycle
  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    psel  = 1'b1;
    paddr = addr;
    @(negedge clk);
    cycle++;
    penable = 1'b1;
    @(negedge clk);
    cycle++;
    data = prdata;
    if (unknown_controls() != "") fail($sformatf("unknown in a read:%s", unknown_controls()));
    if (pready !== 1'b1) fail($sformatf("no pready_o in the read of 0x%03h", addr));
    if (pslverr !== 1'b0) fail($sformatf("pslverr_o in the read of 0x%03h", addr));
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // One request to a disabled program, which the specification answers with an error
  task automatic error_request();
    int unsigned waited;
    req_valid = 1'b1;
    req_prog = 3'd0;
    req_index = '0;
    waited = 0;
    while (req_ready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      cycle++;
      waited++;
    end
    @(negedge clk);
    cycle++;
    req_valid = 1'b0;
    for (int unsigned k = 1; k < Latency; k++) begin
      if (rsp_valid !== 1'b0)
        fail($sformatf("rsp_valid_o is %b %0d cycles after acceptance", rsp_valid, k));
      @(negedge clk);
      cycle++;
    end
    if (rsp_valid !== 1'b1) fail("no response to the request");
    if (rsp_error !== 1'b1 || rsp_result !== '0 || rsp_pred !== '0) begin
      fail($sformatf(
           "response error %b result %h pred %b, expected an error with zeros",
           rsp_error,
           rsp_result,
           rsp_pred
           ));
    end
    @(negedge clk);
    cycle++;
    if (rsp_valid !== 1'b0) fail("rsp_valid_o high for more than one cycle");
  endtask

  initial begin
    logic [31:0] data;
    int unsigned ready_after;
    string names;

    // Assert reset away from the clock edge, with every register unknown
    #(AssertSkew);
    rst_n = 1'b0;
    $display("reset check: rst_ni low for %0d cycles", ResetCycles);
    repeat (ResetCycles) begin
      @(negedge clk);
      cycle++;
      names = high_in_reset();
      if (names != "") fail($sformatf("not low in reset:%s", names));
    end

    // Release reset right after an edge and watch the clear
    @(posedge clk);
    #(ReleaseSkew);
    rst_n = 1'b1;
    $display("reset check: rst_ni released, watching %0d idle cycles", WatchCycles);
    ready_after = 0;
    for (int unsigned after = 1; after <= WatchCycles; after++) begin
      @(negedge clk);
      cycle++;
      check_idle_cycle(after);
      if (ready_after == 0 && req_ready === 1'b1) ready_after = after;
      else if (ready_after != 0 && req_ready !== 1'b1)
        fail("req_ready_o fell with nothing to lower it");
    end
    $display("reset check: req_ready_o rose %0d cycles after the release", ready_after);
    if (ready_after < ClearMin || ready_after > ClearMax) begin
      fail($sformatf(
           "req_ready_o rose %0d cycles after the release, expected %0d to %0d",
           ready_after,
           ClearMin,
           ClearMax
           ));
    end
    $display("reset check: unknown response data bits: result %0d, predicate %0d, error %0d",
             $countbits(rsp_result, 1'bx, 1'bz), $countbits(rsp_pred, 1'bx, 1'bz),
             $countbits(rsp_error, 1'bx, 1'bz));

    // Identifier, parameters and status
    apb_read(RegId, data);
    if (data !== IdValue) fail($sformatf("ID reads %h, expected %h", data, IdValue));
    apb_read(RegParams, data);
    if (data !== ParamsValue) fail($sformatf("PARAMS reads %h, expected %h", data, ParamsValue));
    apb_read(RegStatus, data);
    if (data !== 32'h1) fail($sformatf("STATUS reads %h, expected READY alone", data));

    // One request to a disabled program, then its counts
    error_request();
    repeat (2) begin
      @(negedge clk);
      cycle++;
    end
    apb_read(RegRequests, data);
    if (data !== 32'd1) fail($sformatf("REQUESTS reads %h, expected 1", data));
    apb_read(RegErrors, data);
    if (data !== 32'd1) fail($sformatf("ERRORS reads %h, expected 1", data));
    $display("reset check: ID, PARAMS, STATUS and one error request as specified");

    foreach (unknown_cycles[names]) begin
      $display("reset check: unknown after reset:%s in %0d of %0d cycles", names,
               unknown_cycles[names], WatchCycles);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end
    $display("TEST FAILED: %0d errors", errors);
    $fatal(1, "reset check failed");
  end

endmodule

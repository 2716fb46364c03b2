// Common testbench clock, reset and verdict

  logic        clk;
  logic        rst_n;
  int unsigned errors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Hold reset for a number of falling edges
  task automatic hold_reset(int unsigned edges);
    rst_n = 1'b0;
    repeat (edges) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Read the cycles per mix, or take the default
  function automatic int unsigned cycles_per_mix(int unsigned default_cycles);
    int unsigned value;
    if (!$value$plusargs("cycles=%d", value)) begin
      value = default_cycles;
    end
    return value;
  endfunction

  // Print the verdict and end the run
  task automatic finish_test(bit passed, string failure);
    if (passed) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %s", failure);
    end
    $finish;
  endtask

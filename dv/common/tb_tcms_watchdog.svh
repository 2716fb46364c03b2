// Common testbench watchdog

  // Include this after the test's initial block. Static processes take their
  // random seeds in declaration order, so a watchdog placed ahead of the test
  // would change its stimulus.
  localparam longint unsigned WatchdogCycles = 64'd50000000;

  // Stop a hung run after a fixed number of cycles
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $error("watchdog: simulation did not finish in %0d cycles", WatchdogCycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

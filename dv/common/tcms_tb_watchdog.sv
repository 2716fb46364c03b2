// Testbench cycle watchdog

module tcms_tb_watchdog #(
    parameter longint unsigned Cycles = 64'd50000000
) (
    input logic clk_i
);

  // Stop a hung run after a fixed number of cycles
  initial begin
    repeat (Cycles) @(posedge clk_i);
    $error("watchdog: simulation did not finish in %0d cycles", Cycles);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

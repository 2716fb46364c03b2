// Integrated clock gate, simulation model

module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic enable_q;

  // Hold the enable while the clock is high
  always_latch begin
    if (!CLK) begin
      enable_q = ENA || SE;
    end
  end

  // Gate the clock
  assign GCLK = CLK && enable_q;

endmodule

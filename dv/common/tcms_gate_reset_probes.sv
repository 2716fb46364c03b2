// Reset probes of the gate-level reset checks

package tcms_gate_reset_pkg;

  localparam int unsigned FailuresShown = 10;

  int unsigned tiles = 0;
  int unsigned clock_gates = 0;
  int unsigned failures = 0;
  int unsigned reset_enables[string];

  // Record one enable that a probe saw at an edge in reset
  function automatic void enabled_in_reset(string path, string pin, logic value);
    if (value === 1'b1) reset_enables[{pin, " high"}]++;
    else reset_enables[{pin, " unknown"}]++;
    failures++;
    if (failures <= FailuresShown) begin
      $error("%0t: %s of %s is %b at an edge with rst_ni low", $time, pin, path, value);
    end
  endfunction

endpackage

// Reset probe of one register-file tile

module tcms_gate_reset_tile_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic read_en_i,
    input logic write_en_i
);

  initial tcms_gate_reset_pkg::tiles++;

  // Check both enables at every edge in reset
  always @(posedge clk_i) begin
    logic write_en;
    logic read_en;
    write_en = $sampled(write_en_i);
    read_en  = $sampled(read_en_i);
    if ($sampled(rst_ni) === 1'b0) begin
      if (write_en !== 1'b0) begin
        tcms_gate_reset_pkg::enabled_in_reset($sformatf("%m"), "tile wen_in", write_en);
      end
      if (read_en !== 1'b0) begin
        tcms_gate_reset_pkg::enabled_in_reset($sformatf("%m"), "tile ren_in", read_en);
      end
    end
  end

endmodule

// Reset probe of one clock-gate cell

module tcms_gate_reset_gate_probe (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i
);

  initial tcms_gate_reset_pkg::clock_gates++;

  // Check the enable at every edge in reset
  always @(posedge clk_i) begin
    logic enable;
    enable = $sampled(enable_i);
    if ($sampled(rst_ni) === 1'b0 && enable !== 1'b0) begin
      tcms_gate_reset_pkg::enabled_in_reset($sformatf("%m"), "clock gate ENA", enable);
    end
  end

endmodule

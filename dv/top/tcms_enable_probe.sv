// Enable counters bound into the RAM wrapper, the pipeline register and the
// clock gate

package tcms_enable_probe_pkg;
  longint unsigned ram_reads = 0;
  longint unsigned ram_writes = 0;
  longint unsigned ram_nonzero_writes = 0;
  longint unsigned ram_clears = 0;
  longint unsigned pipe_enables = 0;
  longint unsigned gate_enables = 0;
  longint unsigned gate_test_cycles = 0;
  int unsigned gate_probes = 0;
endpackage

module tcms_ram_enable_probe (
    input logic             clk_i,
    input logic             re_i,
    input logic             we_i,
    input logic [1:0]       wmask_i,
    input logic [1:0][31:0] wdata_i,
    input logic             clr_i
);

  // Count a write that puts a nonzero value into a written half
  always @(posedge clk_i) begin
    if (re_i === 1'b1) tcms_enable_probe_pkg::ram_reads++;
    if (clr_i === 1'b1) tcms_enable_probe_pkg::ram_clears++;
    if (we_i === 1'b1) begin
      tcms_enable_probe_pkg::ram_writes++;
      if ((wmask_i[0] && wdata_i[0] != '0) || (wmask_i[1] && wdata_i[1] != '0)) begin
        tcms_enable_probe_pkg::ram_nonzero_writes++;
      end
    end
  end

endmodule

module tcms_pipe_enable_probe (
    input logic clk_i,
    input logic en_i
);

  always @(posedge clk_i) begin
    if (en_i === 1'b1) tcms_enable_probe_pkg::pipe_enables++;
  end

endmodule

module tcms_gate_enable_probe (
    input logic clk_i,
    input logic en_i,
    input logic test_en_i
);

  // Count the gates bound, so a test can tell that the probe is in place
  initial tcms_enable_probe_pkg::gate_probes++;

  // Sample both enables on the free-running clock, where the gate's latch sees them
  always @(posedge clk_i) begin
    if (en_i !== 1'b0 || test_en_i !== 1'b0) tcms_enable_probe_pkg::gate_enables++;
    if (test_en_i === 1'b1) tcms_enable_probe_pkg::gate_test_cycles++;
  end

endmodule

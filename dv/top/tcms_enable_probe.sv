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

  // Enables seen while a test holds rst_ni low, and the first probes that saw them
  localparam int unsigned ResetHitLimit = 8;
  bit reset_window = 1'b0;
  longint unsigned reset_ram_reads = 0;
  longint unsigned reset_ram_writes = 0;
  longint unsigned reset_ram_clears = 0;
  longint unsigned reset_pipe_enables = 0;
  longint unsigned reset_gate_enables = 0;
  int unsigned reset_probes_hit = 0;
  bit reset_hit_seen[string];
  string reset_hit_names[$];
  realtime reset_hit_times[$];

  function automatic void clear_reset_window();
    reset_ram_reads = 0;
    reset_ram_writes = 0;
    reset_ram_clears = 0;
    reset_pipe_enables = 0;
    reset_gate_enables = 0;
    reset_probes_hit = 0;
    reset_hit_seen.delete();
    reset_hit_names.delete();
    reset_hit_times.delete();
  endfunction

  // Keep the first enable of each probe port, in the order seen
  function automatic void reset_hit(string name, realtime at);
    if (reset_hit_seen.exists(name)) return;
    reset_hit_seen[name] = 1'b1;
    reset_probes_hit++;
    if (reset_hit_names.size() < ResetHitLimit) begin
      reset_hit_names.push_back(name);
      reset_hit_times.push_back(at);
    end
  endfunction

  function automatic longint unsigned reset_enable_total();
    return reset_ram_reads + reset_ram_writes + reset_ram_clears + reset_pipe_enables +
        reset_gate_enables;
  endfunction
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

  // Name the enables inside a reset window
  always @(posedge clk_i) begin
    if (tcms_enable_probe_pkg::reset_window) begin
      if (re_i === 1'b1) begin
        tcms_enable_probe_pkg::reset_ram_reads++;
        tcms_enable_probe_pkg::reset_hit($sformatf("%m re_i"), $realtime);
      end
      if (we_i === 1'b1) begin
        tcms_enable_probe_pkg::reset_ram_writes++;
        tcms_enable_probe_pkg::reset_hit($sformatf("%m we_i"), $realtime);
      end
      if (clr_i === 1'b1) begin
        tcms_enable_probe_pkg::reset_ram_clears++;
        tcms_enable_probe_pkg::reset_hit($sformatf("%m clr_i"), $realtime);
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
    if (tcms_enable_probe_pkg::reset_window && en_i === 1'b1) begin
      tcms_enable_probe_pkg::reset_pipe_enables++;
      tcms_enable_probe_pkg::reset_hit($sformatf("%m en_i"), $realtime);
    end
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
    if (tcms_enable_probe_pkg::reset_window && (en_i !== 1'b0 || test_en_i !== 1'b0)) begin
      tcms_enable_probe_pkg::reset_gate_enables++;
      tcms_enable_probe_pkg::reset_hit($sformatf("%m en_i %b test_en_i %b", en_i, test_en_i),
                                       $realtime);
    end
  end

endmodule

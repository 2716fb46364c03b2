// Stateful stage enable probe

package tcms_salu_enable_probe_pkg;

  // Free-running clock, driven by the testbench
  logic free_clk;

  // Enables on the wrapper's own clock
  longint unsigned ram_reads = 0;
  longint unsigned ram_writes = 0;
  longint unsigned ram_clears = 0;
  longint unsigned pipe_enables = 0;
  longint unsigned gate_enables = 0;

  // Enables seen on the free-running clock, whatever the wrapper's clock does
  longint unsigned ram_levels = 0;
  longint unsigned pipe_levels = 0;
  longint unsigned gate_levels = 0;

  // Bound instances
  int unsigned ram_probes = 0;
  int unsigned pipe_probes = 0;
  int unsigned gate_probes = 0;

  // Enables of every kind on the free-running clock
  function automatic longint unsigned all_levels();
    return ram_levels + pipe_levels + gate_levels;
  endfunction

  function automatic longint unsigned all_enables();
    return ram_reads + ram_writes + ram_clears + pipe_enables + gate_enables;
  endfunction

  function automatic string summary();
    return $sformatf(
        "ram reads %0d writes %0d clears %0d, pipe enables %0d, gate enables %0d (free clock: ram %0d pipe %0d gate %0d; probes ram %0d pipe %0d gate %0d)",
        ram_reads,
        ram_writes,
        ram_clears,
        pipe_enables,
        gate_enables,
        ram_levels,
        pipe_levels,
        gate_levels,
        ram_probes,
        pipe_probes,
        gate_probes
    );
  endfunction

endpackage

module tcms_salu_enable_probe #(
    parameter int unsigned Kind = 0
) (
    input logic clk_i,
    input logic re_i,
    input logic we_i,
    input logic clr_i,
    input logic en_i
);
  import tcms_salu_enable_probe_pkg::*;

  localparam int unsigned KindRam = 0;
  localparam int unsigned KindPipe = 1;
  localparam int unsigned KindGate = 2;

  // Register the instance
  initial begin
    case (Kind)
      KindRam:  ram_probes++;
      KindPipe: pipe_probes++;
      default:  gate_probes++;
    endcase
  end

  // Count on the wrapper's own clock. An unknown enable counts, so that an
  // undriven enable cannot pass the idle check.
  always @(posedge clk_i) begin
    case (Kind)
      KindRam: begin
        if (re_i !== 1'b0) ram_reads++;
        if (we_i !== 1'b0) ram_writes++;
        if (clr_i !== 1'b0) ram_clears++;
      end
      KindPipe: if (en_i !== 1'b0) pipe_enables++;
      default:  if (en_i !== 1'b0) gate_enables++;
    endcase
  end

  // Count levels on the free-running clock, which also sees enables while a
  // gated wrapper clock is stopped
  always @(posedge free_clk) begin
    case (Kind)
      KindRam:  if (re_i !== 1'b0 || we_i !== 1'b0 || clr_i !== 1'b0) ram_levels++;
      KindPipe: if (en_i !== 1'b0) pipe_levels++;
      default:  if (en_i !== 1'b0) gate_levels++;
    endcase
  end

endmodule

// A netlist run leaves the probes out, because it has none of these modules
`ifndef TCMS_SALU_NETLIST

bind tcms_ram_1r1w tcms_salu_enable_probe #(
    .Kind(0)
) u_salu_enable_probe (
    .clk_i(clk_i),
    .re_i (re_i),
    .we_i (we_i),
    .clr_i(clr_i),
    .en_i (1'b0)
);

bind tcms_pipe_reg tcms_salu_enable_probe #(
    .Kind(1)
) u_salu_enable_probe (
    .clk_i(clk_i),
    .re_i (1'b0),
    .we_i (1'b0),
    .clr_i(1'b0),
    .en_i (en_i)
);

bind tcms_clock_gate tcms_salu_enable_probe #(
    .Kind(2)
) u_salu_enable_probe (
    .clk_i(clk_i),
    .re_i (1'b0),
    .we_i (1'b0),
    .clr_i(1'b0),
    .en_i (en_i)
);

`endif

// Report stream sink

module tcms_report_sink #(
    parameter int unsigned Seed = 23
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         tvalid_i,
    output logic         tready_o,
    input  logic [191:0] tdata_i
);

  import tcms_top_tb_pkg::*;

  int unsigned     stall_percent = 0;
  bit              hold = 1'b0;
  bit              wait_each = 1'b0;
  longint unsigned received = 0;
  tb_random        rng = new(Seed);

  initial tready_o = 1'b0;

  always @(posedge clk_i) begin
    if (tvalid_i && tready_o && rst_ni) begin
      received++;
    end
    // In the wait-each mode every report waits one cycle with valid high
    if (wait_each) begin
      tready_o <= !hold && tvalid_i && !tready_o;
    end else begin
      tready_o <= !hold && !rng.chance(stall_percent);
    end
  end

  ReportStable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    tvalid_i && !tready_o |=> tvalid_i && $stable(
      tdata_i
  ))
  else $error("report sink: report changed before its handshake");

  ReportKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(tvalid_i) && (!tvalid_i || !$isunknown(tdata_i)))
  else $error("report sink: unknown valid or data");

endmodule

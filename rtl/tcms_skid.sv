// Skid buffer

`include "tcms_assert.svh"

module tcms_skid #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_en_i,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid_q;
  logic skid_valid_q;
  logic in_fire;
  logic out_load;
  logic out_data_en;
  logic skid_data_en;
  logic out_data_clk;
  logic skid_data_clk;
  T     out_data_d;
  T     skid_data_q;

  // Accept while the skid entry is free
  assign in_ready_o = !skid_valid_q;
  assign in_fire    = in_valid_i && in_ready_o;

  // Refill the output entry when it is empty or drains
  assign out_load   = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || in_fire;
      skid_valid_q <= 1'b0;
    end else if (in_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Data registers
  assign out_data_en  = out_load && (skid_valid_q || in_fire);
  assign skid_data_en = !out_load && in_fire;
  assign out_data_d   = skid_valid_q ? skid_data_q : in_data_i;

  // Clock each data register only when it loads
  tcms_clock_gate u_out_gate (
      .clk_i    (clk_i),
      .en_i     (out_data_en),
      .test_en_i(test_en_i),
      .clk_o    (out_data_clk)
  );

  tcms_clock_gate u_skid_gate (
      .clk_i    (clk_i),
      .en_i     (skid_data_en),
      .test_en_i(test_en_i),
      .clk_o    (skid_data_clk)
  );

  tcms_pipe_reg #(
      .T(T)
  ) u_out_data (
      .clk_i(out_data_clk),
      .en_i (out_data_en),
      .d_i  (out_data_d),
      .q_o  (out_data_o)
  );

  tcms_pipe_reg #(
      .T(T)
  ) u_skid_data (
      .clk_i(skid_data_clk),
      .en_i (skid_data_en),
      .d_i  (in_data_i),
      .q_o  (skid_data_q)
  );

  assign out_valid_o = out_valid_q;

  // Handshake checks
  `TCMS_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TCMS_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)
  `TCMS_ASSUME(InHold_M, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  `TCMS_ASSERT(OutHold_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `TCMS_ASSERT(SkidBehindOut_A, skid_valid_q |-> out_valid_q)
  `TCMS_ASSERT(NoOverflow_A, in_fire && !out_load |-> !skid_valid_q)

endmodule

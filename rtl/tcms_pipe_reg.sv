// Pipeline stage register

module tcms_pipe_reg #(
    parameter type T = logic
) (
    input  logic clk_i,
    input  logic en_i,
    input  T     d_i,
    output T     q_o
);

  // Hold unless enabled
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      q_o <= d_i;
    end
  end

endmodule

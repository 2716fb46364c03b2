// Dual-port FIFO

`include "tcms_assert.svh"

module tcms_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 4
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   test_en_i,
    input  logic [            1:0] push_i,
    input  T                       push_data_i [2],
    input  logic [            1:0] pop_i,
    output T                       head_data_o [2],
    output logic [            1:0] head_valid_o,
    output logic [$clog2(Depth):0] count_o,
    output logic [$clog2(Depth):0] free_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = PtrWidth + 1;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;

  ptr_t               write_ptr_q;
  ptr_t               read_ptr_q;
  count_t             count_q;
  count_t             free_q;
  count_t             count_d;
  count_t             push_count;
  count_t             pop_count;
  logic   [      1:0] head_valid_q;
  logic   [Depth-1:0] entry_en;
  logic   [Depth-1:0] entry_clk;
  T                   entry_d      [Depth];
  T                   entry_q      [Depth];

  // Count this cycle's pushes and pops
  assign push_count = count_t'(push_i[0]) + count_t'(push_i[1]);
  assign pop_count  = count_t'(pop_i[0]) + count_t'(pop_i[1]);
  assign count_d    = count_q + push_count - pop_count;

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
      free_q       <= count_t'(Depth);
      head_valid_q <= '0;
    end else begin
      write_ptr_q  <= write_ptr_q + ptr_t'(push_count);
      read_ptr_q   <= read_ptr_q + ptr_t'(pop_count);
      count_q      <= count_d;
      free_q       <= free_q + pop_count - push_count;
      head_valid_q <= {count_d >= count_t'(2), count_d != '0};
    end
  end

  // Write the pushed entries
  for (genvar i = 0; i < Depth; i++) begin : g_entry
    always_comb begin
      entry_en[i] = 1'b0;
      entry_d[i]  = push_data_i[0];
      if (push_i[0] && write_ptr_q == ptr_t'(i)) begin
        entry_en[i] = 1'b1;
      end else if (push_i[1] && write_ptr_q + ptr_t'(1) == ptr_t'(i)) begin
        entry_en[i] = 1'b1;
        entry_d[i]  = push_data_i[1];
      end
    end

    // Clock the entry only in the cycle it is written
    tcms_clock_gate u_entry_gate (
        .clk_i    (clk_i),
        .en_i     (entry_en[i]),
        .test_en_i(test_en_i),
        .clk_o    (entry_clk[i])
    );

    tcms_pipe_reg #(
        .T(T)
    ) u_entry (
        .clk_i(entry_clk[i]),
        .en_i (entry_en[i]),
        .d_i  (entry_d[i]),
        .q_o  (entry_q[i])
    );
  end

  // Read the two oldest entries
  assign head_data_o[0] = entry_q[read_ptr_q];
  assign head_data_o[1] = entry_q[read_ptr_q+ptr_t'(1)];
  assign head_valid_o   = head_valid_q;
  assign count_o        = count_q;
  assign free_o         = free_q;

  // Usage checks
  `TCMS_ASSERT_INIT(DepthPow2_A, Depth >= 2 && (Depth & (Depth - 1)) == 0)
  `TCMS_ASSERT_KNOWN(PushKnown_A, push_i)
  `TCMS_ASSERT_KNOWN(PopKnown_A, pop_i)
  `TCMS_ASSERT(PushContiguous_A, push_i[1] |-> push_i[0])
  `TCMS_ASSERT(PopContiguous_A, pop_i[1] |-> pop_i[0])
  `TCMS_ASSERT(NoOverflow_A, push_count <= free_q)
  `TCMS_ASSERT(NoUnderflow_A, pop_count <= count_q)
  `TCMS_ASSERT(CountFree_A, count_q + free_q == count_t'(Depth))
  `TCMS_ASSERT(HeadValid_A, head_valid_q == {count_q >= count_t'(2), count_q != '0})

endmodule

// RAM FIFO with a prefetched head

`include "tcms_assert.svh"

module tcms_fifo_ram #(
    parameter type         T        = logic,
    parameter int unsigned Depth    = 32,
    parameter bit          UseTiles = 1'b1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   test_en_i,
    input  logic [            1:0] push_i,
    input  T                       push_data_i [2],
    input  logic                   pop_i,
    output T                       head_data_o,
    output logic [            1:0] head_valid_o,
    output logic [$clog2(Depth):0] count_o,
    output logic [$clog2(Depth):0] free_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = PtrWidth + 1;
  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned BankAddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned BufferEntries = 2;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;
  typedef logic [1:0] buffer_count_t;

  // Occupancy
  count_t                            count_q;
  count_t                            free_q;
  count_t                            count_d;
  count_t                            push_count;
  logic          [              1:0] head_valid_q;

  // RAM part, entries behind the buffer
  ptr_t                              ram_write_ptr_q;
  ptr_t                              ram_read_ptr_q;
  count_t                            ram_count_q;
  count_t                            ram_push_count;
  logic                              ram_read;
  logic                              landing_q;
  logic                              landing_bank_q;
  logic          [              1:0] ram_push;
  T                                  ram_slot_data   [            2];
  logic          [        Banks-1:0] bank_re;
  logic          [        Banks-1:0] bank_we;
  bank_addr_t    [        Banks-1:0] bank_waddr;
  T                                  bank_wdata      [        Banks];
  T                                  bank_rdata      [        Banks];
  T                                  landing_data;

  // Head buffer, oldest entries
  buffer_count_t                     buffer_count_q;
  buffer_count_t                     buffer_keep;
  logic                              buffer_read_q;
  logic                              buffer_write_q;
  logic          [              1:0] bypass;
  logic          [BufferEntries-1:0] buffer_en;
  logic          [BufferEntries-1:0] buffer_clk;
  T                                  buffer_d        [BufferEntries];
  T                                  buffer_q        [BufferEntries];

  // Count this cycle's pushes
  assign push_count = count_t'(push_i[0]) + count_t'(push_i[1]);
  assign count_d    = count_q + push_count - count_t'(pop_i);

  // Entries left in the buffer before this cycle's fills
  assign buffer_keep = buffer_count_q - buffer_count_t'(pop_i) + buffer_count_t'(landing_q);

  // Read ahead while the buffer can take the word one cycle later
  assign ram_read = ram_count_q != '0 && buffer_keep <= buffer_count_t'(1);

  // Write pushes straight into the buffer, behind a landing word, while
  // nothing older waits in the RAM
  always_comb begin
    logic open;
    open      = ram_count_q == '0;
    bypass[0] = push_i[0] && open && buffer_keep < buffer_count_t'(BufferEntries);
    bypass[1] = push_i[1] && open && buffer_keep == '0;
    ram_push  = push_i & ~bypass;
  end

  // Send the rest to the RAM in order, alternating banks
  always_comb begin
    ram_push_count   = count_t'(ram_push[0]) + count_t'(ram_push[1]);
    ram_slot_data[0] = bypass[0] ? push_data_i[1] : push_data_i[0];
    ram_slot_data[1] = push_data_i[1];
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic first_here;
      ptr_t slot_ptr;
      first_here       = ram_write_ptr_q[0] == bank[0];
      slot_ptr         = first_here ? ram_write_ptr_q : ram_write_ptr_q + ptr_t'(1);
      bank_we[bank]    = first_here ? ram_push_count >= count_t'(1) : ram_push_count == count_t'(2);
      bank_waddr[bank] = bank_addr_t'(slot_ptr >> 1);
      bank_wdata[bank] = first_here ? ram_slot_data[0] : ram_slot_data[1];
      bank_re[bank]    = ram_read && ram_read_ptr_q[0] == bank[0];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    tcms_ram_1r1w_wide #(
        .Width   ($bits(T)),
        .Depth   (BankDepth),
        .UseTiles(UseTiles)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .test_en_i (test_en_i),
        .re_i   (bank_re[bank]),
        .raddr_i(bank_addr_t'(ram_read_ptr_q >> 1)),
        .rdata_o(bank_rdata[bank]),
        .we_i   (bank_we[bank]),
        .waddr_i(bank_waddr[bank]),
        .wdata_i(bank_wdata[bank])
    );
  end

  assign landing_data = bank_rdata[landing_bank_q];

  // Fill the buffer in order: the landing word, then the bypassed pushes
  for (genvar i = 0; i < BufferEntries; i++) begin : g_buffer
    always_comb begin
      if (buffer_write_q == 1'(i)) begin
        buffer_en[i] = landing_q || bypass[0];
        buffer_d[i]  = landing_q ? landing_data : push_data_i[0];
      end else begin
        buffer_en[i] = (landing_q && bypass[0]) || bypass[1];
        buffer_d[i]  = landing_q ? push_data_i[0] : push_data_i[1];
      end
    end

    // Clock the entry only in the cycle it is written
    tcms_clock_gate u_buffer_gate (
        .clk_i    (clk_i),
        .en_i     (buffer_en[i]),
        .test_en_i(test_en_i),
        .clk_o    (buffer_clk[i])
    );

    tcms_pipe_reg #(
        .T(T)
    ) u_buffer (
        .clk_i(buffer_clk[i]),
        .en_i (buffer_en[i]),
        .d_i  (buffer_d[i]),
        .q_o  (buffer_q[i])
    );
  end

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q         <= '0;
      free_q          <= count_t'(Depth);
      head_valid_q    <= '0;
      ram_write_ptr_q <= '0;
      ram_read_ptr_q  <= '0;
      ram_count_q     <= '0;
      landing_q       <= 1'b0;
      landing_bank_q  <= 1'b0;
      buffer_count_q  <= '0;
      buffer_read_q   <= 1'b0;
      buffer_write_q  <= 1'b0;
    end else begin
      count_q         <= count_d;
      free_q          <= free_q + count_t'(pop_i) - push_count;
      head_valid_q    <= {count_d >= count_t'(2), count_d != '0};
      ram_write_ptr_q <= ram_write_ptr_q + ptr_t'(ram_push_count);
      ram_read_ptr_q  <= ram_read_ptr_q + ptr_t'(ram_read);
      ram_count_q     <= ram_count_q + ram_push_count - count_t'(ram_read);
      landing_q       <= ram_read;
      if (ram_read) begin
        landing_bank_q <= ram_read_ptr_q[0];
      end
      buffer_count_q <= buffer_keep + buffer_count_t'(bypass[0]) + buffer_count_t'(bypass[1]);
      buffer_read_q  <= buffer_read_q ^ pop_i;
      buffer_write_q <= buffer_write_q ^ landing_q ^ bypass[0] ^ bypass[1];
    end
  end

  assign head_data_o  = buffer_q[buffer_read_q];
  assign head_valid_o = head_valid_q;
  assign count_o      = count_q;
  assign free_o       = free_q;

  // Usage checks
  `TCMS_ASSERT_INIT(DepthPow2_A, Depth >= 4 && (Depth & (Depth - 1)) == 0)
  `TCMS_ASSERT_KNOWN(PushKnown_A, push_i)
  `TCMS_ASSERT_KNOWN(PopKnown_A, pop_i)
  `TCMS_ASSERT(PushContiguous_A, push_i[1] |-> push_i[0])
  `TCMS_ASSERT(NoOverflow_A, push_count <= free_q)
  `TCMS_ASSERT(NoUnderflow_A, pop_i |-> head_valid_q[0])
  `TCMS_ASSERT(CountFree_A, count_q + free_q == count_t'(Depth))

  // The head is always in the buffer, so it is seen one cycle after its push
  // exactly as in the flop FIFO
  `TCMS_ASSERT(HeadValid_A, head_valid_q == {count_q >= count_t'(2), count_q != '0})
  `TCMS_ASSERT(HeadInBuffer_A, (count_q != '0) == (buffer_count_q != '0))
  `TCMS_ASSERT(CountSplit_A,
               count_q == count_t'(buffer_count_q) + count_t'(landing_q) + ram_count_q)
  `TCMS_ASSERT(BufferBound_A, buffer_count_q <= buffer_count_t'(BufferEntries))
  `TCMS_ASSERT(LandingRoom_A, landing_q |-> buffer_keep <= buffer_count_t'(BufferEntries))
  `TCMS_ASSERT(RamBound_A, ram_count_q <= count_t'(Depth))
  `TCMS_ASSERT(BypassInOrder_A, bypass != '0 |-> ram_count_q == '0)
  `TCMS_ASSERT(ReadOrBypass_A, !(ram_read && bypass != '0))

endmodule

// Queue RAM, one read and one write port

`include "tcms_assert.svh"

module tcms_ram_1r1w_wide #(
    parameter  int unsigned Width     = 64,
    parameter  int unsigned Depth     = 128,
    parameter  bit          UseTiles  = 1'b1,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Drives the gates of the flop build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 test_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  localparam int unsigned TileWords = 128;
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileAddrWidth = $clog2(TileWords);

  typedef logic [Width-1:0] word_t;

  if (UseTiles) begin : g_tiles

    localparam int unsigned Columns = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned TileRows = (Depth + TileWords - 1) / TileWords;
    localparam int unsigned RowSelWidth = (TileRows > 1) ? $clog2(TileRows) : 1;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    typedef logic [RowSelWidth-1:0] row_sel_t;
    typedef logic [PaddedWidth-1:0] padded_t;

    row_sel_t                     read_row;
    row_sel_t                     write_row;
    logic     [TileAddrWidth-1:0] read_word_addr;
    logic     [TileAddrWidth-1:0] write_word_addr;
    padded_t                      write_data;
    padded_t                      row_rdata       [TileRows];

    // Split addresses into tile row and tile word
    if (TileRows > 1) begin : g_row_sel
      assign read_row        = raddr_i[AddrWidth-1:TileAddrWidth];
      assign write_row       = waddr_i[AddrWidth-1:TileAddrWidth];
      assign read_word_addr  = raddr_i[TileAddrWidth-1:0];
      assign write_word_addr = waddr_i[TileAddrWidth-1:0];
    end else begin : g_one_row
      assign read_row        = '0;
      assign write_row       = '0;
      assign read_word_addr  = TileAddrWidth'(raddr_i);
      assign write_word_addr = TileAddrWidth'(waddr_i);
    end

    assign write_data = padded_t'(wdata_i);

    // Macro tiles, one row of columns per 128 words
    for (genvar r = 0; r < TileRows; r++) begin : g_row
      logic read_en;
      logic write_en;

      assign read_en  = re_i && read_row == row_sel_t'(r);
      assign write_en = we_i && write_row == row_sel_t'(r);

      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (read_en),
            .raddr_in (read_word_addr),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wen_in   (write_en),
            .waddr_in (write_word_addr),
            .wdata_in (write_data[c*TileWidth+:TileWidth]),
            .wmask_in ('1)
        );
      end
    end

    // Select the tile row read last and drop the padding
    if (TileRows > 1) begin : g_row_mux
      row_sel_t read_row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_row_q <= '0;
        end else if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_o = word_t'(row_rdata[read_row_q]);
    end else begin : g_row_direct
      assign rdata_o = word_t'(row_rdata[0]);
    end

  end else begin : g_flops

    word_t mem_q[Depth];
    logic read_clk;

    // Write one word, clocking only that word
    for (genvar w = 0; w < Depth; w++) begin : g_word
      logic word_en;
      logic word_clk;

      assign word_en = we_i && waddr_i == AddrWidth'(w);

      tcms_clock_gate u_word_gate (
          .clk_i    (clk_i),
          .en_i     (word_en),
          .test_en_i(test_en_i),
          .clk_o    (word_clk)
      );

      tcms_pipe_reg #(
          .T(word_t)
      ) u_word (
          .clk_i(word_clk),
          .en_i (word_en),
          .d_i  (wdata_i),
          .q_o  (mem_q[w])
      );
    end

    // Read into a held output register
    tcms_clock_gate u_read_gate (
        .clk_i    (clk_i),
        .en_i     (re_i),
        .test_en_i(test_en_i),
        .clk_o    (read_clk)
    );

    tcms_pipe_reg #(
        .T(word_t)
    ) u_read (
        .clk_i(read_clk),
        .en_i (re_i),
        .d_i  (mem_q[raddr_i]),
        .q_o  (rdata_o)
    );

  end

  // A tile returns X for a word read and written on one edge
  `TCMS_ASSERT(NoSameWord_A, re_i && we_i |-> raddr_i != waddr_i)

  // Port checks
  `TCMS_ASSERT_INIT(DepthPow2_A, Depth >= 2 && (Depth & (Depth - 1)) == 0)
  `TCMS_ASSERT_KNOWN(ReadEnableKnown_A, re_i)
  `TCMS_ASSERT_KNOWN(WriteEnableKnown_A, we_i)
  `TCMS_ASSERT(ReadAddrKnown_A, re_i |-> !$isunknown(raddr_i))
  `TCMS_ASSERT(WriteAddrKnown_A, we_i |-> !$isunknown(waddr_i))

endmodule

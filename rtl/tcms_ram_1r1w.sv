// Bank RAM, one read and one write port

`include "tcms_assert.svh"

module tcms_ram_1r1w #(
    parameter  int unsigned Depth         = 512,
    parameter  int unsigned HalfWidth     = 32,
    localparam int unsigned AddrWidth     = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned TileWords     = 128,
    localparam int unsigned TileAddrWidth = $clog2(TileWords),
    localparam int unsigned Halves        = 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    re_i,
    input  logic [    AddrWidth-1:0]                raddr_i,
    output logic [       Halves-1:0][HalfWidth-1:0] rdata_o,
    input  logic                                    we_i,
    input  logic [    AddrWidth-1:0]                waddr_i,
    input  logic [       Halves-1:0]                wmask_i,
    input  logic [       Halves-1:0][HalfWidth-1:0] wdata_i,
    input  logic                                    clr_i,
    input  logic [TileAddrWidth-1:0]                clr_addr_i
);

  localparam int unsigned WordWidth = Halves * HalfWidth;
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit UseTiles = Depth * WordWidth > FlopLimitBits;

  typedef logic [Halves-1:0][HalfWidth-1:0] word_t;

  if (UseTiles) begin : g_tiles

    localparam int unsigned Tiles = (Depth + TileWords - 1) / TileWords;
    localparam int unsigned TileSelWidth = (Tiles > 1) ? $clog2(Tiles) : 1;

    typedef logic [TileSelWidth-1:0] tile_sel_t;

    // Tiles are 64 bits wide, so only 32-bit halves map onto them
    `TCMS_ASSERT_INIT(TileHalfWidth_A, HalfWidth == 32)

    tile_sel_t                     read_tile;
    tile_sel_t                     write_tile;
    tile_sel_t                     read_tile_q;
    logic      [TileAddrWidth-1:0] read_word_addr;
    logic      [TileAddrWidth-1:0] write_word_addr;
    logic      [    WordWidth-1:0] write_data;
    logic      [    WordWidth-1:0] write_mask;
    word_t                         tile_rdata      [Tiles];

    // Split pair-word addresses into tile and tile word
    assign read_word_addr = raddr_i[TileAddrWidth-1:0];

    if (Tiles > 1) begin : g_tile_sel
      assign read_tile  = raddr_i[AddrWidth-1:TileAddrWidth];
      assign write_tile = waddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_tile
      assign read_tile  = '0;
      assign write_tile = '0;
    end

    // Take the clear, which zeroes one tile word in every tile, or the write
    always_comb begin
      write_word_addr = clr_i ? clr_addr_i : waddr_i[TileAddrWidth-1:0];
      write_data      = clr_i ? '0 : wdata_i;
      for (int h = 0; h < Halves; h++) begin
        write_mask[h*HalfWidth+:HalfWidth] = {HalfWidth{clr_i || wmask_i[h]}};
      end
    end

    // Remember the tile of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_tile_q <= '0;
      end else if (re_i) begin
        read_tile_q <= read_tile;
      end
    end

    // Macro tiles
    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      logic                 read_en;
      logic                 write_en;
      logic [WordWidth-1:0] read_word;

      assign read_en  = re_i && read_tile == tile_sel_t'(t);
      assign write_en = clr_i || (we_i && write_tile == tile_sel_t'(t));

      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (read_en),
          .raddr_in (read_word_addr),
          .rdata_out(read_word),
          .wen_in   (write_en),
          .waddr_in (write_word_addr),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );

      assign tile_rdata[t] = read_word;

      `TCMS_ASSERT(MacroNoSameWord_A, read_en && write_en |-> read_word_addr != write_word_addr)
    end

    // Select the tile read last
    assign rdata_o = tile_rdata[read_tile_q];

  end else begin : g_flops

    word_t mem_q  [Depth];
    word_t read_q;

    // Write and clear the flop array
    for (genvar w = 0; w < Depth; w++) begin : g_word
      always_ff @(posedge clk_i) begin
        if (clr_i) begin
          if (clr_addr_i == TileAddrWidth'(w)) begin
            mem_q[w] <= '0;
          end
        end else if (we_i && waddr_i == AddrWidth'(w)) begin
          for (int h = 0; h < Halves; h++) begin
            if (wmask_i[h]) begin
              mem_q[w][h] <= wdata_i[h];
            end
          end
        end
      end
    end

    // Read into a held output register
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_q <= '0;
        for (int w = 0; w < Depth; w++) begin
          if (raddr_i == AddrWidth'(w)) begin
            read_q <= mem_q[w];
          end
        end
      end
    end

    assign rdata_o = read_q;

  end

  // A tile returns X for a word read and written on one edge. No caller may do
  // that, and the scoreboard delays an update read that would meet a commit
  // write of its pair word.
  `TCMS_ASSERT(NoSamePairWord_A, re_i && we_i |-> raddr_i != waddr_i)

  // Port checks
  `TCMS_ASSERT_KNOWN(ReadEnableKnown_A, re_i)
  `TCMS_ASSERT_KNOWN(WriteEnableKnown_A, we_i)
  `TCMS_ASSERT_KNOWN(ClearKnown_A, clr_i)
  `TCMS_ASSERT(ReadAddrKnown_A, re_i |-> !$isunknown(raddr_i))
  `TCMS_ASSERT(WriteAddrKnown_A, we_i |-> !$isunknown(waddr_i) && !$isunknown(wmask_i))
  `TCMS_ASSERT(ReadAddrRange_A, re_i |-> int'(raddr_i) < Depth)
  `TCMS_ASSERT(WriteAddrRange_A, we_i |-> int'(waddr_i) < Depth)
  `TCMS_ASSERT(ClearAlone_A, clr_i |-> !re_i && !we_i)

endmodule

// Bank RAM, one read and one write port

`include "tcms_assert.svh"

module tcms_ram_1r1w #(
    parameter  int unsigned Depth         = 512,
    localparam int unsigned AddrWidth     = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned TileWords     = 128,
    localparam int unsigned TileAddrWidth = $clog2(TileWords),
    localparam int unsigned Halves        = 2,
    localparam int unsigned HalfWidth     = 32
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

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [Halves-1:0] mask_t;
  typedef logic [Halves-1:0][HalfWidth-1:0] word_t;

  logic  [Halves-1:0] collide_q;
  word_t              read_data;

  // Flag halves read and written in one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collide_q <= '0;
    end else if (re_i) begin
      collide_q <= (we_i && waddr_i == raddr_i) ? wmask_i : '0;
    end
  end

  // Expose a missing forward in simulation by returning X for such a half.
  always_comb begin
    rdata_o = read_data;
`ifndef SYNTHESIS
    for (int h = 0; h < Halves; h++) begin
      if (collide_q[h]) begin
        rdata_o[h] = 'x;
      end
    end
`endif
  end

  if (UseTiles) begin : g_tiles

    localparam int unsigned Tiles = (Depth + TileWords - 1) / TileWords;
    localparam int unsigned TileSelWidth = (Tiles > 1) ? $clog2(Tiles) : 1;
    localparam int unsigned BufferEntries = 2;
    localparam int unsigned Slots = BufferEntries + 1;

    typedef logic [TileSelWidth-1:0] tile_sel_t;

    typedef struct packed {
      addr_t addr;
      word_t data;
    } payload_t;

    mask_t     [BufferEntries-1:0] buffer_valid_q;
    payload_t                      buffer_q        [BufferEntries];
    mask_t     [BufferEntries-1:0] buffer_valid_d;
    payload_t                      buffer_d        [BufferEntries];
    logic      [BufferEntries-1:0] buffer_en;
    logic      [BufferEntries-1:0] merge_hit;
    mask_t     [        Slots-1:0] slot_valid;
    payload_t                      slot            [        Slots];
    logic      [        Slots-1:0] slot_ready;
    logic      [        Slots-1:0] drain_sel;
    logic                          drain_valid;
    payload_t                      drain;
    mask_t                         drain_mask;
    logic                          place_new;
    logic                          place_ok;
    logic      [BufferEntries-1:0] place_sel;
    mask_t                         forward_hit;
    word_t                         forward_data;
    mask_t                         forward_valid_q;
    word_t                         forward_data_q;
    tile_sel_t                     read_tile_q;
    word_t                         tile_rdata      [        Tiles];

    tile_sel_t                     read_tile;
    tile_sel_t                     drain_tile;
    logic      [TileAddrWidth-1:0] read_word_addr;
    logic      [TileAddrWidth-1:0] drain_word_addr;

    // Split pair-word addresses into tile and tile word
    assign read_word_addr  = raddr_i[TileAddrWidth-1:0];
    assign drain_word_addr = drain.addr[TileAddrWidth-1:0];

    if (Tiles > 1) begin : g_tile_sel
      assign read_tile  = raddr_i[AddrWidth-1:TileAddrWidth];
      assign drain_tile = drain.addr[AddrWidth-1:TileAddrWidth];
    end else begin : g_one_tile
      assign read_tile  = '0;
      assign drain_tile = '0;
    end

    // Merge a write into the buffer entry of the same pair word
    for (genvar k = 0; k < BufferEntries; k++) begin : g_merge
      assign merge_hit[k] = we_i && (|buffer_valid_q[k]) && buffer_q[k].addr == waddr_i;

      always_comb begin
        slot_valid[k] = buffer_valid_q[k];
        slot[k]       = buffer_q[k];
        if (merge_hit[k]) begin
          slot_valid[k] = buffer_valid_q[k] | wmask_i;
          for (int h = 0; h < Halves; h++) begin
            if (wmask_i[h]) begin
              slot[k].data[h] = wdata_i[h];
            end
          end
        end
      end
    end

    // Offer an unmerged write as the third slot
    assign slot_valid[Slots-1] = (we_i && !(|merge_hit)) ? wmask_i : '0;
    assign slot[Slots-1]       = '{addr: waddr_i, data: wdata_i};

    // Drain one slot whose word is not read this cycle
    always_comb begin
      drain_sel = '0;
      for (int s = 0; s < Slots; s++) begin
        slot_ready[s] = (|slot_valid[s]) && !clr_i && !(re_i && slot[s].addr == raddr_i);
      end
      for (int s = Slots - 1; s >= 0; s--) begin
        if (slot_ready[s]) begin
          drain_sel = Slots'(1) << s;
        end
      end
    end

    always_comb begin
      drain      = '0;
      drain_mask = '0;
      for (int s = 0; s < Slots; s++) begin
        if (drain_sel[s]) begin
          drain      = slot[s];
          drain_mask = slot_valid[s];
        end
      end
    end

    assign drain_valid = |drain_sel;

    // Keep what was not drained, placing a new write in a free entry
    assign place_new   = (|slot_valid[Slots-1]) && !drain_sel[Slots-1];

    always_comb begin
      place_sel = '0;
      place_ok  = 1'b0;
      for (int k = BufferEntries - 1; k >= 0; k--) begin
        if (!(|slot_valid[k]) || drain_sel[k]) begin
          place_sel = BufferEntries'(1) << k;
          place_ok  = 1'b1;
        end
      end
      if (!place_new) begin
        place_sel = '0;
      end
    end

    for (genvar k = 0; k < BufferEntries; k++) begin : g_buffer
      always_comb begin
        buffer_valid_d[k] = drain_sel[k] ? '0 : slot_valid[k];
        buffer_d[k]       = slot[k];
        buffer_en[k]      = merge_hit[k] && !drain_sel[k];
        if (place_sel[k]) begin
          buffer_valid_d[k] = slot_valid[Slots-1];
          buffer_d[k]       = slot[Slots-1];
          buffer_en[k]      = 1'b1;
        end

        // Drop entries whose tile word is cleared in every tile
        if (clr_i && buffer_q[k].addr[TileAddrWidth-1:0] == clr_addr_i) begin
          buffer_valid_d[k] = '0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          buffer_valid_q[k] <= '0;
        end else begin
          buffer_valid_q[k] <= buffer_valid_d[k];
        end
      end

      tcms_pipe_reg #(
          .T(payload_t)
      ) u_buffer (
          .clk_i(clk_i),
          .en_i (buffer_en[k]),
          .d_i  (buffer_d[k]),
          .q_o  (buffer_q[k])
      );
    end

    // Forward buffered halves to the read
    always_comb begin
      forward_hit  = '0;
      forward_data = buffer_q[0].data;
      for (int k = 0; k < BufferEntries; k++) begin
        if ((|buffer_valid_q[k]) && buffer_q[k].addr == raddr_i) begin
          forward_hit  = buffer_valid_q[k];
          forward_data = buffer_q[k].data;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_valid_q <= '0;
        read_tile_q     <= '0;
      end else if (re_i) begin
        forward_valid_q <= forward_hit;
        read_tile_q     <= read_tile;
      end
    end

    tcms_pipe_reg #(
        .T(word_t)
    ) u_forward_data (
        .clk_i(clk_i),
        .en_i (re_i && (|forward_hit)),
        .d_i  (forward_data),
        .q_o  (forward_data_q)
    );

    // Macro tiles
    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      logic                     read_en;
      logic                     write_en;
      logic [TileAddrWidth-1:0] write_addr;
      logic [    WordWidth-1:0] write_data;
      logic [    WordWidth-1:0] write_mask;
      logic [    WordWidth-1:0] read_word;

      assign read_en  = re_i && read_tile == tile_sel_t'(t);
      assign write_en = clr_i || (drain_valid && drain_tile == tile_sel_t'(t));

      always_comb begin
        write_addr = drain_word_addr;
        write_data = drain.data;
        for (int h = 0; h < Halves; h++) begin
          write_mask[h*HalfWidth+:HalfWidth] = {HalfWidth{drain_mask[h]}};
        end
        if (clr_i) begin
          write_addr = clr_addr_i;
          write_data = '0;
          write_mask = '1;
        end
      end

      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (read_en),
          .raddr_in (read_word_addr),
          .rdata_out(read_word),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );

      assign tile_rdata[t] = read_word;

      `TCMS_ASSERT(MacroNoSameWord_A, read_en && write_en |-> read_word_addr != write_addr)
    end

    // Select the tile and the forwarded halves
    always_comb begin
      for (int h = 0; h < Halves; h++) begin
        read_data[h] = forward_valid_q[h] ? forward_data_q[h] : tile_rdata[read_tile_q][h];
      end
    end

    // Write buffer checks
    `TCMS_ASSERT(BufferNoOverflow_A, place_new |-> place_ok)
    `TCMS_ASSERT(
        BufferDistinct_A,
        (|buffer_valid_q[0]) && (|buffer_valid_q[1]) |-> buffer_q[0].addr != buffer_q[1].addr)
    `TCMS_ASSERT(BufferDrains_A,
                 !re_i && !we_i && !clr_i |=> buffer_valid_q[1] == '0 || buffer_valid_q[0] == '0)
    `TCMS_COVER(BufferFull_C, (|buffer_valid_q[0]) && (|buffer_valid_q[1]))
    `TCMS_COVER(ForwardHalf_C, re_i && forward_hit != '0 && forward_hit != '1)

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

    assign read_data = read_q;

  end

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

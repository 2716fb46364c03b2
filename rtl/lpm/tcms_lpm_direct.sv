// LPM direct levels and default route

`include "tcms_assert.svh"

module tcms_lpm_direct
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        test_en_i,
    // Stage H
    input  op_t                         op_h_i,
    input  logic           [Levels-1:0] level_active_i,
    input  write_desc_t                 write_i,
    // Stage C
    input  op_t                         op_c_i,
    // Stage P, registered
    output level_match_t   [Levels-1:0] match_o,
    output default_route_t              default_o,
    output bitmap_t                     probe_bitmap_o
);

  localparam int unsigned BitIndexWidth = $clog2(BitmapWidth);
  localparam int unsigned SpareWidth = HalfWidth - BitmapWidth;

  // Stage H
  logic      h_lookup;
  logic      h_probe;
  logic      h_write;
  logic      h_clear;
  level_t    h_level;
  logic      h_length_set;

  // Default route
  logic      default_write_n_q;
  logic      default_write_c_q;
  logic      default_write_p_q;
  logic      default_clear_n_q;
  logic      default_clear_c_q;
  logic      default_clear_p_q;
  logic      default_load;
  logic      default_valid_q;
  logic      default_clk;
  next_hop_t default_next_hop_d;
  next_hop_t default_next_hop_q;

  // Decode the op in H
  assign h_lookup = op_h_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP};
  assign h_probe = op_h_i.kind == OP_PROBE;
  assign h_write = op_h_i.kind == OP_WRITE;
  assign h_clear = op_h_i.kind == OP_CLEAR;
  assign h_level = length_level(op_h_i.length);
  assign h_length_set = op_h_i.length != '0;

  // Direct levels

  if (DirectLevels > 0) begin : g_direct

    // Top key bits that address the deepest direct level, its half included
    localparam int unsigned StemBits = LevelSpan * (DirectLevels - 1);
    localparam int unsigned AddrKeyWidth = (StemBits > 0) ? StemBits : 1;

    typedef logic [AddrKeyWidth-1:0] addr_key_t;
    typedef logic [ColumnHalves-1:0][HalfWidth-1:0] column_t;
    typedef level_match_t [DirectLevels-1:0] matches_t;

    // Stage H
    logic      [DirectLevels-1:0] read_d;
    logic      [DirectLevels-1:0] write_d;
    logic                         access;
    addr_key_t                    addr_key_d;

    // Stage N
    logic      [DirectLevels-1:0] read_q;
    logic      [DirectLevels-1:0] write_q;
    logic                         clear_q;
    logic                         addr_clk;
    addr_key_t                    addr_key_q;
    logic                         row_clk;
    row_t                         row_q;
    logic                         bitmap_clk;
    bitmap_t                      write_bitmap_q;
    column_t                      write_column;

    // Stage C
    logic      [DirectLevels-1:0] read_c_q;
    column_t   [DirectLevels-1:0] rdata;
    bitmap_t   [DirectLevels-1:0] bitmap;
    matches_t                     match_c;
    bitmap_t                      probe_bitmap_c;
    logic                         c_lookup;
    logic                         c_probe;

    // Stage P
    logic      [DirectLevels-1:0] match_valid_q;
    logic                         match_clk;
    matches_t                     match_q;
    logic                         probe_valid_q;
    logic                         probe_clk;
    bitmap_t                      probe_bitmap_q;

    // Longest offset of a level whose route bit is set under the nibble
    function automatic level_match_t longest_match(bitmap_t map, logic [NibbleWidth-1:0] nibble);
      level_match_t match;
      match = '0;
      for (int unsigned o = 0; o < LevelSpan; o++) begin
        if (map[BitIndexWidth'(bitmap_bit(offset_t'(o), nibble))]) begin
          match.hit    = 1'b1;
          match.offset = offset_t'(o);
        end
      end
      return match;
    endfunction

    // Pick the levels that the op reads or writes
    for (genvar d = 0; d < DirectLevels; d++) begin : g_select
      logic command_here;

      assign command_here = h_length_set && h_level == level_t'(d);
      assign read_d[d] = level_active_i[d] && (h_lookup || (h_probe && command_here));
      assign write_d[d] = h_write && write_i.direct_we && command_here;
    end

    assign access = read_d != '0 || write_d != '0;
    assign addr_key_d = addr_key_t'(op_h_i.key[KeyWidth-1-:AddrKeyWidth]);

    // Register the RAM controls for N
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q   <= '0;
        write_q  <= '0;
        clear_q  <= 1'b0;
        read_c_q <= '0;
      end else begin
        read_q   <= read_d;
        write_q  <= write_d;
        clear_q  <= h_clear;
        read_c_q <= read_q;
      end
    end

    tcms_clock_gate u_addr_gate (
        .clk_i    (clk_i),
        .en_i     (access),
        .test_en_i(test_en_i),
        .clk_o    (addr_clk)
    );

    tcms_pipe_reg #(
        .T(addr_key_t)
    ) u_addr_key (
        .clk_i(addr_clk),
        .en_i (access),
        .d_i  (addr_key_d),
        .q_o  (addr_key_q)
    );

    tcms_clock_gate u_row_gate (
        .clk_i    (clk_i),
        .en_i     (h_clear),
        .test_en_i(test_en_i),
        .clk_o    (row_clk)
    );

    tcms_pipe_reg #(
        .T(row_t)
    ) u_row (
        .clk_i(row_clk),
        .en_i (h_clear),
        .d_i  (op_h_i.row),
        .q_o  (row_q)
    );

    tcms_clock_gate u_bitmap_gate (
        .clk_i    (clk_i),
        .en_i     (write_d != '0),
        .test_en_i(test_en_i),
        .clk_o    (bitmap_clk)
    );

    tcms_pipe_reg #(
        .T(bitmap_t)
    ) u_write_bitmap (
        .clk_i(bitmap_clk),
        .en_i (write_d != '0),
        .d_i  (write_i.direct_bitmap),
        .q_o  (write_bitmap_q)
    );

    // Put the bitmap on both halves and let the mask pick one
    assign write_column = {ColumnHalves{HalfWidth'(write_bitmap_q)}};

    // Level RAMs, two bitmaps to a word
    for (genvar d = 0; d < DirectLevels; d++) begin : g_level
      localparam int unsigned Depth = (d == 0) ? 1 : (1 << (LevelSpan * d - 1));
      localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;

      logic [   AddrWidth-1:0] addr;
      logic                    half_n;
      logic                    half_c;
      logic [ColumnHalves-1:0] write_mask;

      // Split the stem into its word and half
      if (d == 0) begin : g_root
        assign addr   = '0;
        assign half_n = 1'b0;
        assign half_c = 1'b0;
      end else begin : g_stem
        assign addr   = addr_key_q[AddrKeyWidth-1-:AddrWidth];
        assign half_n = addr_key_q[AddrKeyWidth-LevelSpan*d];
        assign half_c = op_c_i.key[KeyWidth-LevelSpan*d];
      end

      assign write_mask = {half_n, !half_n};

      tcms_ram_1r1w #(
          .Depth    (Depth),
          .HalfWidth(HalfWidth)
      ) u_ram (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .re_i      (read_q[d]),
          .raddr_i   (addr),
          .rdata_o   (rdata[d]),
          .we_i      (write_q[d]),
          .waddr_i   (addr),
          .wmask_i   (write_mask),
          .wdata_i   (write_column),
          .clr_i     (clear_q),
          .clr_addr_i(row_q)
      );

      // Match the stem's bitmap with the key's next nibble
      assign bitmap[d]  = half_c ? rdata[d][1][BitmapWidth-1:0] : rdata[d][0][BitmapWidth-1:0];
      assign match_c[d] = longest_match(bitmap[d], key_nibble(op_c_i.key, level_t'(d)));

      // The two bits above every bitmap are written 0 and read back 0
      `TCMS_ASSERT(SpareBitsZero_A,
                   read_c_q[d] |-> rdata[d][1][HalfWidth-1-:SpareWidth] == '0
                                && rdata[d][0][HalfWidth-1-:SpareWidth] == '0)
    end

    // Take the bitmap of the probed level, the only one read
    always_comb begin
      probe_bitmap_c = '0;
      for (int unsigned d = 0; d < DirectLevels; d++) begin
        probe_bitmap_c = probe_bitmap_c | ({BitmapWidth{read_c_q[d]}} & bitmap[d]);
      end
    end

    assign c_lookup = read_c_q != '0 && op_c_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP};
    assign c_probe  = read_c_q != '0 && op_c_i.kind == OP_PROBE;

    // Register the matches and the probed bitmap into P
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        match_valid_q <= '0;
        probe_valid_q <= 1'b0;
      end else begin
        match_valid_q <= c_lookup ? read_c_q : '0;
        probe_valid_q <= c_probe;
      end
    end

    tcms_clock_gate u_match_gate (
        .clk_i    (clk_i),
        .en_i     (c_lookup),
        .test_en_i(test_en_i),
        .clk_o    (match_clk)
    );

    tcms_pipe_reg #(
        .T(matches_t)
    ) u_match (
        .clk_i(match_clk),
        .en_i (c_lookup),
        .d_i  (match_c),
        .q_o  (match_q)
    );

    tcms_clock_gate u_probe_gate (
        .clk_i    (clk_i),
        .en_i     (c_probe),
        .test_en_i(test_en_i),
        .clk_o    (probe_clk)
    );

    tcms_pipe_reg #(
        .T(bitmap_t)
    ) u_probe_bitmap (
        .clk_i(probe_clk),
        .en_i (c_probe),
        .d_i  (probe_bitmap_c),
        .q_o  (probe_bitmap_q)
    );

    // Drive the levels that were not read with 0
    for (genvar j = 0; j < Levels; j++) begin : g_match_out
      if (j < DirectLevels) begin : g_direct_level
        assign match_o[j] = match_valid_q[j] ? match_q[j] : '0;
      end else begin : g_hashed_level
        assign match_o[j] = '0;
      end
    end

    assign probe_bitmap_o = probe_valid_q ? probe_bitmap_q : '0;

    // Leave the hashed levels' flags and the write fields of other tables unused
    logic unused_bits;
    assign unused_bits = ^{
            level_active_i[Levels-1:DirectLevels],
            op_c_i.length,
            op_c_i.row,
            write_i.node_we,
            write_i.node_bank,
            write_i.node_way,
            write_i.node_entry,
            write_i.route_we,
            write_i.route_bank,
            write_i.route_way,
            write_i.route_entry
        };

    // Checks
    `TCMS_ASSERT(ReadOrWrite_A, read_q == '0 || write_q == '0)
    `TCMS_ASSERT(WriteOneLevel_A, $onehot0(write_q))
    `TCMS_ASSERT(ProbeOneLevel_A, h_probe |-> $onehot0(read_d))
    `TCMS_ASSERT(ClearAlone_A, clear_q |-> read_q == '0 && write_q == '0)
    `TCMS_ASSERT(DirectWriteLevel_A,
                 h_write && write_i.direct_we |-> h_length_set && int'(h_level) < DirectLevels)
    `TCMS_ASSERT(ReadDataKnown_A, c_lookup || c_probe |-> !$isunknown({match_c, probe_bitmap_c}))
    `TCMS_ASSERT_KNOWN(MatchKnown_A, match_o)
    `TCMS_ASSERT_KNOWN(ProbeBitmapKnown_A, probe_bitmap_o)
    `TCMS_COVER(LookupHit_C, match_valid_q != '0 && match_q[DirectLevels-1].hit)
    `TCMS_COVER(ProbeRead_C, probe_valid_q)
    `TCMS_COVER(Write_C, write_q != '0)

  end else begin : g_no_direct

    assign match_o = '0;
    assign probe_bitmap_o = '0;

    // Leave the fields that only direct levels use unused
    logic unused_bits;
    assign unused_bits = ^{
            h_lookup,
            h_probe,
            h_level,
            h_length_set,
            level_active_i,
            op_h_i.key,
            op_c_i,
            write_i.direct_we,
            write_i.direct_bitmap,
            write_i.node_we,
            write_i.node_bank,
            write_i.node_way,
            write_i.node_entry,
            write_i.route_we,
            write_i.route_bank,
            write_i.route_way,
            write_i.route_entry
        };

  end

  // Default route

  // Carry the write and clear flags to P and update the register at the end of
  // P, not N. The register then holds at P what every op saw in N, so
  // default_o needs no stage registers of its own. The engine holds write_i
  // until its write op has passed R.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_write_n_q <= 1'b0;
      default_write_c_q <= 1'b0;
      default_write_p_q <= 1'b0;
      default_clear_n_q <= 1'b0;
      default_clear_c_q <= 1'b0;
      default_clear_p_q <= 1'b0;
    end else begin
      default_write_n_q <= h_write && write_i.default_we;
      default_write_c_q <= default_write_n_q;
      default_write_p_q <= default_write_c_q;
      default_clear_n_q <= h_clear && op_h_i.row == '0;
      default_clear_c_q <= default_clear_n_q;
      default_clear_p_q <= default_clear_c_q;
    end
  end

  assign default_load = default_write_p_q || default_clear_p_q;
  assign default_next_hop_d = default_clear_p_q ? '0 : write_i.default_route.next_hop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_valid_q <= 1'b0;
    end else if (default_clear_p_q) begin
      default_valid_q <= 1'b0;
    end else if (default_write_p_q) begin
      default_valid_q <= write_i.default_route.valid;
    end
  end

  tcms_clock_gate u_default_gate (
      .clk_i    (clk_i),
      .en_i     (default_load),
      .test_en_i(test_en_i),
      .clk_o    (default_clk)
  );

  tcms_pipe_reg #(
      .T(next_hop_t)
  ) u_default_next_hop (
      .clk_i(default_clk),
      .en_i (default_load),
      .d_i  (default_next_hop_d),
      .q_o  (default_next_hop_q)
  );

  assign default_o.valid = default_valid_q;
  assign default_o.next_hop = default_valid_q ? default_next_hop_q : '0;

  // Checks
  `TCMS_ASSERT(DefaultWriteLength_A, h_write && write_i.default_we |-> op_h_i.length == '0)
  `TCMS_ASSERT(DefaultOneUpdate_A, !(default_write_p_q && default_clear_p_q))
  `TCMS_ASSERT(DefaultWriteKnown_A, default_write_p_q |-> !$isunknown(write_i.default_route))
  `TCMS_ASSERT_KNOWN(DefaultKnown_A, default_o)
  `TCMS_COVER(DefaultWrite_C, default_write_p_q && write_i.default_route.valid)
  `TCMS_COVER(DefaultClear_C, default_clear_p_q && default_valid_q)

endmodule

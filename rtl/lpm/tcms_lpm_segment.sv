// LPM node segment

`include "tcms_assert.svh"

module tcms_lpm_segment
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_en_i,
    input  level_range_t    [Levels-1:0] ranges_i,
    input  logic            [Levels-1:0] level_active_i,
    // Stage H
    input  op_t                          op_h_i,
    input  level_hash_t     [Levels-1:0] hash_h_i,
    input  write_desc_t                  write_i,
    // Stage C
    input  op_t                          op_c_i,
    // Stage P, registered
    output segment_result_t              result_o,
    output node_probe_t                  probe_o
);

  localparam int unsigned EntryBits = NodeEntryHalves * HalfWidth;
  localparam int unsigned PadWidth = EntryBits - NodeEntryWidth;
  localparam int unsigned WordHalves = NodeColumns * ColumnHalves;
  localparam int unsigned BitIndexWidth = $clog2(BitmapWidth);
  localparam int unsigned RangeEndWidth = RangeWidth + 1;
  localparam logic [RangeEndWidth-1:0] IndexValue = RangeEndWidth'(Index);

  typedef logic [ColumnHalves-1:0][HalfWidth-1:0] column_t;
  typedef logic [NodeEntryHalves-1:0][HalfWidth-1:0] entry_halves_t;
  typedef logic [WordHalves-1:0][HalfWidth-1:0] word_halves_t;
  typedef logic [Banks-1:0][SegmentWays-1:0] ways_t;
  typedef seg_bucket_t [Banks-1:0] buckets_t;
  typedef logic [WordHalves-1:0] half_flags_t;
  typedef logic [Banks-1:0][NodeColumns-1:0] bank_columns_t;
  typedef word_halves_t [Banks-1:0] bank_words_t;
  typedef node_entry_t [Banks-1:0][SegmentWays-1:0] bank_entries_t;
  typedef logic [NibbleWidth-1:0] nibble_t;

  // What N writes
  typedef struct packed {
    entry_halves_t entry;
    half_flags_t   halves;
  } write_data_t;

  // Owner
  logic            [Levels-1:0] owns;
  logic                         owned;
  level_t                       owner;
  level_hash_t                  owner_hash;
  logic                         owner_active;

  // Stage H
  logic                         h_lookup;
  logic                         h_probe;
  logic                         h_write;
  logic                         h_clear;
  logic                         h_selected;
  logic                         h_command_here;
  logic                         read_d;
  logic                         write_node;
  logic                         address_load;
  half_flags_t                  way_halves;
  bank_columns_t                write_d;
  node_entry_t                  write_entry;
  write_data_t                  write_data_d;

  // Stage N
  logic                         read_q;
  bank_columns_t                write_q;
  logic                         clear_q;
  logic                         bucket_clk;
  buckets_t                     bucket_q;
  logic                         row_clk;
  row_t                         row_q;
  logic                         write_clk;
  write_data_t                  write_data_q;
  word_halves_t                 write_word;

  // Stage C
  logic                         read_c_q;
  bank_words_t                  read_word;
  bank_entries_t                entries;
  stem_t                        stem_c;
  nibble_t                      nibble_c;
  ways_t                        way_valid;
  ways_t                        way_match;
  logic                         found;
  logic                         found_bank;
  seg_way_t                     found_way;
  bitmap_t                      found_bitmap;
  level_match_t                 longest;
  logic                         c_lookup;
  logic                         c_probe;
  segment_result_t              result_d;
  node_probe_t                  probe_d;

  // Stage P
  logic                         result_valid_q;
  logic                         result_clk;
  segment_result_t              result_q;
  logic                         probe_valid_q;
  logic                         probe_clk;
  node_probe_t                  probe_q;

  // Longest offset of the level whose route bit is set under the nibble
  function automatic level_match_t longest_match(bitmap_t map, nibble_t nibble);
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

  // Owner

  // Find the hashed level whose range holds this segment
  always_comb begin
    owns = '0;
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      owns[j] = ranges_i[j].count != '0
             && IndexValue >= RangeEndWidth'(ranges_i[j].first)
             && IndexValue < RangeEndWidth'(ranges_i[j].first) + RangeEndWidth'(ranges_i[j].count);
    end
  end

  // Select the owner's number, hash and flag
  always_comb begin
    owner        = '0;
    owner_hash   = '0;
    owner_active = 1'b0;
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      owner        = owner | (owns[j] ? level_t'(j) : '0);
      owner_hash   = owner_hash | (owns[j] ? hash_h_i[j] : '0);
      owner_active = owner_active | (owns[j] && level_active_i[j]);
    end
  end

  assign owned = owns != '0;

  // Stage H

  assign h_lookup = op_h_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP};
  assign h_probe = op_h_i.kind == OP_PROBE;
  assign h_write = op_h_i.kind == OP_WRITE;
  assign h_clear = op_h_i.kind == OP_CLEAR;

  // Check that the stem falls here and that a command's level owns the segment
  assign h_selected = owned && owner_hash.segment == segment_t'(Index);
  assign h_command_here = op_h_i.length != '0 && length_level(op_h_i.length) == owner;

  assign read_d = h_selected && owner_active && (h_lookup || (h_probe && h_command_here));
  assign write_node = h_selected && h_write && write_i.node_we && h_command_here;
  assign address_load = read_d || write_node;

  // Mark the halves of the written way
  for (genvar h = 0; h < WordHalves; h++) begin : g_way_half
    localparam int unsigned Way = h / NodeEntryHalves;

    if (Way < SegmentWays) begin : g_way
      assign way_halves[h] = write_i.node_way == seg_way_t'(Way);
    end else begin : g_spare
      assign way_halves[h] = 1'b0;
    end
  end

  // Enable only the columns of that way in the written bank
  for (genvar b = 0; b < Banks; b++) begin : g_write_bank
    for (genvar c = 0; c < NodeColumns; c++) begin : g_write_column
      assign write_d[b][c] = write_node && write_i.node_bank == 1'(b)
                          && way_halves[c*ColumnHalves+:ColumnHalves] != '0;
    end
  end

  // Write a freed entry as zeros, so no stale stem or bitmap stays behind
  assign write_entry = write_i.node_entry.valid ? write_i.node_entry : '0;
  assign write_data_d.entry = EntryBits'(write_entry);
  assign write_data_d.halves = way_halves;

  // Register the RAM controls for N
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      write_q  <= '0;
      clear_q  <= 1'b0;
      read_c_q <= 1'b0;
    end else begin
      read_q   <= read_d;
      write_q  <= write_d;
      clear_q  <= h_clear;
      read_c_q <= read_q;
    end
  end

  tcms_clock_gate u_bucket_gate (
      .clk_i    (clk_i),
      .en_i     (address_load),
      .test_en_i(test_en_i),
      .clk_o    (bucket_clk)
  );

  tcms_pipe_reg #(
      .T(buckets_t)
  ) u_bucket (
      .clk_i(bucket_clk),
      .en_i (address_load),
      .d_i  (owner_hash.bucket),
      .q_o  (bucket_q)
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

  tcms_clock_gate u_write_gate (
      .clk_i    (clk_i),
      .en_i     (write_node),
      .test_en_i(test_en_i),
      .clk_o    (write_clk)
  );

  tcms_pipe_reg #(
      .T(write_data_t)
  ) u_write_data (
      .clk_i(write_clk),
      .en_i (write_node),
      .d_i  (write_data_d),
      .q_o  (write_data_q)
  );

  // Stage N

  // Repeat the entry on every way and let the half mask pick one
  for (genvar h = 0; h < WordHalves; h++) begin : g_write_word
    assign write_word[h] = write_data_q.entry[h%NodeEntryHalves];
  end

  // Node banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar c = 0; c < NodeColumns; c++) begin : g_column
      logic    [ColumnHalves-1:0] column_mask;
      column_t                    column_rdata;

      assign column_mask = write_data_q.halves[c*ColumnHalves+:ColumnHalves];

      tcms_ram_1r1w #(
          .Depth    (SegmentBuckets),
          .HalfWidth(HalfWidth)
      ) u_ram (
          .clk_i     (clk_i),
          .rst_ni    (rst_ni),
          .re_i      (read_q),
          .raddr_i   (bucket_q[b]),
          .rdata_o   (column_rdata),
          .we_i      (write_q[b][c]),
          .waddr_i   (bucket_q[b]),
          .wmask_i   (column_mask),
          .wdata_i   (write_word[c*ColumnHalves+:ColumnHalves]),
          .clr_i     (clear_q),
          .clr_addr_i(row_q)
      );

      assign read_word[b][c*ColumnHalves+:ColumnHalves] = column_rdata;
    end
  end

  // Stage C

  // Cut the key to the owner's stem and next nibble
  assign stem_c   = key_stem(op_c_i.key, owner);
  assign nibble_c = key_nibble(op_c_i.key, owner);

  // Compare every way of both buckets with the stem
  for (genvar b = 0; b < Banks; b++) begin : g_compare_bank
    for (genvar w = 0; w < SegmentWays; w++) begin : g_compare_way
      logic [EntryBits-1:0] entry_bits;

      assign entry_bits = read_word[b][w*NodeEntryHalves+:NodeEntryHalves];
      assign entries[b][w] = entry_bits[NodeEntryWidth-1:0];
      assign way_valid[b][w] = entries[b][w].valid;
      assign way_match[b][w] = entries[b][w].valid && entries[b][w].stem == stem_c;

      // Freed and cleared entries are all zeros
      `TCMS_ASSERT(FreeEntryZero_A, read_c_q && !entries[b][w].valid |-> entries[b][w] == '0)

      // Entries are written zero-extended to whole halves
      if (PadWidth > 0) begin : g_pad
        `TCMS_ASSERT(EntryPadZero_A, read_c_q |-> entry_bits[EntryBits-1:NodeEntryWidth] == '0)
      end
    end
  end

  // Take the bank, way and bitmap of the one matching way
  always_comb begin
    found_bank   = 1'b0;
    found_way    = '0;
    found_bitmap = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned w = 0; w < SegmentWays; w++) begin
        found_bank   = found_bank | (way_match[b][w] && b == 1);
        found_way    = found_way | (way_match[b][w] ? seg_way_t'(w) : '0);
        found_bitmap = found_bitmap | (way_match[b][w] ? entries[b][w].bitmap : '0);
      end
    end
  end

  assign found   = way_match != '0;

  // Find the longest route of the node under the key
  assign longest = longest_match(found_bitmap, nibble_c);

  always_comb begin
    result_d = '0;
    if (longest.hit) begin
      result_d.hit    = 1'b1;
      result_d.level  = owner;
      result_d.offset = longest.offset;
    end
  end

  always_comb begin
    probe_d            = '0;
    probe_d.ways_valid = way_valid;
    probe_d.hit        = found;
    probe_d.hit_bank   = found_bank;
    probe_d.hit_way    = found_way;
    probe_d.bitmap     = found_bitmap;
  end

  assign c_lookup = read_c_q && op_c_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP};
  assign c_probe  = read_c_q && op_c_i.kind == OP_PROBE;

  // Register the result and the probe into P
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      probe_valid_q  <= 1'b0;
    end else begin
      result_valid_q <= c_lookup;
      probe_valid_q  <= c_probe;
    end
  end

  tcms_clock_gate u_result_gate (
      .clk_i    (clk_i),
      .en_i     (c_lookup),
      .test_en_i(test_en_i),
      .clk_o    (result_clk)
  );

  tcms_pipe_reg #(
      .T(segment_result_t)
  ) u_result (
      .clk_i(result_clk),
      .en_i (c_lookup),
      .d_i  (result_d),
      .q_o  (result_q)
  );

  tcms_clock_gate u_probe_gate (
      .clk_i    (clk_i),
      .en_i     (c_probe),
      .test_en_i(test_en_i),
      .clk_o    (probe_clk)
  );

  tcms_pipe_reg #(
      .T(node_probe_t)
  ) u_probe (
      .clk_i(probe_clk),
      .en_i (c_probe),
      .d_i  (probe_d),
      .q_o  (probe_q)
  );

  // Drive 0 for every op that this segment did not read
  assign result_o = result_valid_q ? result_q : '0;
  assign probe_o  = probe_valid_q ? probe_q : '0;

  // Leave the key of H, the length and row of C and the other tables' writes unused
  logic unused_bits;
  assign unused_bits = ^{
          op_h_i.key,
          op_c_i.length,
          op_c_i.row,
          write_i.direct_we,
          write_i.direct_bitmap,
          write_i.default_we,
          write_i.default_route,
          write_i.route_we,
          write_i.route_bank,
          write_i.route_way,
          write_i.route_entry
      };

  // Checks

`ifdef TCMS_SVA_ON
  logic h_in_range;

  // Recompute from the owner's range that this segment is the stem's
  assign h_in_range = IndexValue >= RangeEndWidth'(ranges_i[owner].first)
                   && IndexValue < RangeEndWidth'(ranges_i[owner].first)
                                 + RangeEndWidth'(ranges_i[owner].count);
`endif

  `TCMS_ASSERT(OneOwner_A, $onehot0(owns))
  `TCMS_ASSERT(OwnerSteady_A, read_q || read_c_q |-> $stable(owns))
  `TCMS_ASSERT(ReadInSegment_A,
               read_d |-> owned && h_in_range && owner_hash.segment == segment_t'(Index))
  `TCMS_ASSERT(WriteInSegment_A,
               write_node |-> owned && h_in_range && owner_hash.segment == segment_t'(Index))
  `TCMS_ASSERT(NoReadWithWrite_A, !(read_q && write_q != '0))
  `TCMS_ASSERT(ClearAlone_A, clear_q |-> !read_q && write_q == '0)
  `TCMS_ASSERT(WriteOneBank_A, write_q[0] == '0 || write_q[1] == '0)
  `TCMS_ASSERT(OneMatch_A, read_c_q |-> $onehot0(way_match))
  `TCMS_ASSERT(ReadDataKnown_A, read_c_q |-> !$isunknown(read_word))
  `TCMS_ASSERT(WriteKnown_A, write_node |-> !$isunknown({write_data_d, owner_hash.bucket}))
  `TCMS_ASSERT_KNOWN(ResultKnown_A, result_o)
  `TCMS_ASSERT_KNOWN(ProbeKnown_A, probe_o)
  `TCMS_COVER(LookupHit_C, result_valid_q && result_q.hit)
  `TCMS_COVER(LookupNodeNoRoute_C, c_lookup && found && !longest.hit)
  `TCMS_COVER(ProbeHitBank1_C, c_probe && found && found_bank)
  `TCMS_COVER(ProbeBucketsFull_C, c_probe && way_valid == '1)
  `TCMS_COVER(WriteFree_C, write_node && !write_i.node_entry.valid)

endmodule

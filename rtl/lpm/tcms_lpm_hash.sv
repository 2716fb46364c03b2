// LPM stem hashes

`include "tcms_assert.svh"

module tcms_lpm_hash
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_en_i,
    // Stage I
    // The length and row of an op and the ranges of direct levels are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                       op_i,
    input  level_range_t [Levels-1:0] ranges_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Stage H, registered
    output level_hash_t  [Levels-1:0] hash_o
);

  localparam int unsigned ByteWidth = 8;
  localparam int unsigned KeyFieldWidth = ByteWidth * KeyBytes;
  localparam int unsigned SegmentBitsLsb = Banks * SegmentBucketWidth;
  localparam int unsigned NodeHashWidth = SegmentBitsLsb + SegmentWidth;

  typedef logic [NodeHashWidth-1:0] node_hash_t;
  typedef level_hash_t [HashedLevels-1:0] hashed_levels_t;

  // CRC terms of the message bits and of the zero message
  localparam crc_matrix_t CrcMatrix = crc_matrix(NodePoly);
  localparam crc_t ZeroHash = crc_zero(NodePoly);

  logic           hash_en;
  logic           hash_clk;
  hashed_levels_t hash_d;
  hashed_levels_t hash_q;

  // Hash every hashed level's stem
  for (genvar level = DirectLevels; level < Levels; level++) begin : g_level
    localparam key_t StemMask = key_mask('1, length_t'(LevelSpan * level));

    hash_message_t message;
    node_hash_t node_hash;
    segment_t segment_bits;
    segment_t segment_mask;

    // Append the level byte to the stem
    assign message = {ByteWidth'(level), KeyFieldWidth'(op_i.key & StemMask)};

    for (genvar hash_bit = 0; hash_bit < NodeHashWidth; hash_bit++) begin : g_bit
      assign node_hash[hash_bit] = ^(message & CrcMatrix[hash_bit]) ^ ZeroHash[hash_bit];
    end

    // Place the stem in the level's range
    assign segment_bits = node_hash[NodeHashWidth-1:SegmentBitsLsb];
    assign segment_mask = segment_t'(ranges_i[level].count - 1'b1);

    assign hash_d[level-DirectLevels].bucket[0] = node_hash[SegmentBucketWidth-1:0];
    assign hash_d[level-DirectLevels].bucket[1] = node_hash[SegmentBitsLsb-1:SegmentBucketWidth];
    assign hash_d[level-DirectLevels].segment = segment_t'(ranges_i[level].first)
        + (segment_bits & segment_mask);

    // A range that runs past the last segment would wrap here
    `TCMS_ASSERT(SegmentInRange_A,
                 hash_en && ranges_i[level].count != '0
                 |-> int'(hash_d[level-DirectLevels].segment) >= int'(ranges_i[level].first)
                 && int'(hash_d[level-DirectLevels].segment)
                 < int'(ranges_i[level].first) + int'(ranges_i[level].count))
  end

  // Register for ops that read or write nodes
  assign hash_en = op_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP, OP_PROBE, OP_WRITE};

  tcms_clock_gate u_hash_gate (
      .clk_i    (clk_i),
      .en_i     (hash_en),
      .test_en_i(test_en_i),
      .clk_o    (hash_clk)
  );

  tcms_pipe_reg #(
      .T(hashed_levels_t)
  ) u_hash (
      .clk_i(hash_clk),
      .en_i (hash_en),
      .d_i  (hash_d),
      .q_o  (hash_q)
  );

  // Drive every level, direct levels with zero
  for (genvar level = 0; level < Levels; level++) begin : g_out
    if (level < DirectLevels) begin : g_direct
      assign hash_o[level] = '0;
    end else begin : g_hashed
      assign hash_o[level] = hash_q[level-DirectLevels];
    end
  end

  // Hash checks
  `TCMS_ASSERT_INIT(HashBits_A, NodeHashWidth <= CrcWidth && HashedLevels >= 1)
  `TCMS_ASSERT_KNOWN(KindKnown_A, op_i.kind)
  `TCMS_ASSERT(KeyKnown_A, hash_en |-> !$isunknown(op_i.key))

endmodule

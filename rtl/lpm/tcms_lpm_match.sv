// LPM deepest match and route hash

`include "tcms_assert.svh"

module tcms_lpm_match
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           test_en_i,
    // Stage P
    input  op_t                            op_p_i,
    // Only the entries of direct levels carry a match
    /* verilator lint_off UNUSEDSIGNAL */
    input  level_match_t    [  Levels-1:0] direct_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  segment_result_t [Segments-1:0] segments_i,
    input  default_route_t                 default_i,
    // Stage R, registered
    output route_req_t                     req_o
);

  localparam int unsigned ByteWidth = 8;
  localparam int unsigned KeyFieldWidth = ByteWidth * KeyBytes;
  localparam int unsigned RouteHashWidth = Banks * RouteBucketWidth;

  typedef logic [RouteHashWidth-1:0] route_crc_t;

  // Route request behind its kind
  typedef struct packed {
    row_t           row;
    logic           read;
    route_hash_t    bucket;
    key_t           prefix;
    length_t        length;
    default_route_t default_route;
  } req_fields_t;

  // Nibble bits within the length at each offset, top bit first
  function automatic logic [NibbleWidth-1:0] offset_fill(offset_t offset);
    logic [NibbleWidth-1:0] fill;
    unique case (offset)
      2'd0:    fill = 4'b1000;
      2'd1:    fill = 4'b1100;
      2'd2:    fill = 4'b1110;
      default: fill = 4'b1111;
    endcase
    return fill;
  endfunction

  // CRC terms of the message bits and of the zero message
  localparam crc_matrix_t CrcMatrix = crc_matrix(RoutePoly);
  localparam crc_t ZeroHash = crc_zero(RoutePoly);

  // Level results
  logic          [     Levels-1:0]             level_hit;
  offset_t       [     Levels-1:0]             level_offset;
  logic          [     Levels-1:0]             level_deeper;
  logic          [     Levels-1:0]             level_deepest;
  length_t       [     Levels-1:0]             level_length;

  // Deepest match
  logic          [LengthWidth-1:0][Levels-1:0] length_terms;
  length_t                                     matched_length;
  logic                                        matched;
  key_t                                        lookup_mask;
  key_t                                        command_mask;

  // Route tag
  logic                                        op_valid;
  logic                                        is_lookup;
  logic                                        routed;
  key_t                                        mask;
  key_t                                        prefix;
  length_t                                     length;
  hash_message_t                               message;
  route_crc_t                                  route_crc;

  // Stage R register
  req_fields_t                                 fields_d;
  req_fields_t                                 fields_q;
  op_kind_e                                    kind_q;
  logic                                        req_clk;

  assign op_valid = op_p_i.kind != OP_NONE;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    if (level < DirectLevels) begin : g_direct
      assign level_hit[level]    = direct_i[level].hit;
      assign level_offset[level] = direct_i[level].offset;
    end else begin : g_hashed
      logic [Segments-1:0] source;
      logic [OffsetWidth-1:0][Segments-1:0] source_offset;

      // Take the one segment that the stem selected
      for (genvar index = 0; index < Segments; index++) begin : g_segment
        assign source[index] = segments_i[index].hit && segments_i[index].level == level_t'(level);
        for (genvar offset_bit = 0; offset_bit < OffsetWidth; offset_bit++) begin : g_offset
          assign source_offset[offset_bit][index] = source[index]
              && segments_i[index].offset[offset_bit];
        end
      end

      assign level_hit[level] = |source;
      for (genvar offset_bit = 0; offset_bit < OffsetWidth; offset_bit++) begin : g_offset
        assign level_offset[level][offset_bit] = |source_offset[offset_bit];
      end

      `TCMS_ASSERT(OneSource_A, op_valid && level_hit[level] |-> $onehot(source))
    end

    // Flag a match in any deeper level
    if (level == Levels - 1) begin : g_last
      assign level_deeper[level] = 1'b0;
    end else begin : g_inner
      assign level_deeper[level] = |level_hit[Levels-1:level+1];
    end

    assign level_deepest[level] = level_hit[level] && !level_deeper[level];
    assign level_length[level] = length_t'(LevelSpan * level + 1) + length_t'(level_offset[level]);

    // Keep this level's nibble bits down to the matched offset
    assign lookup_mask[KeyWidth-1-LevelSpan*level-:NibbleWidth] = {NibbleWidth{level_deeper[level]}}
        | ({NibbleWidth{level_hit[level]}} & offset_fill(
        level_offset[level]
    ));
  end

  // Select the deepest level's length
  for (genvar length_bit = 0; length_bit < LengthWidth; length_bit++) begin : g_length
    for (genvar level = 0; level < Levels; level++) begin : g_level
      assign length_terms[length_bit][level] = level_deepest[level]
          && level_length[level][length_bit];
    end
    assign matched_length[length_bit] = |length_terms[length_bit];
  end

  assign matched = |level_hit;

  // Take the length of a probe or write from the command
  assign is_lookup = op_p_i.kind == OP_LOOKUP || op_p_i.kind == OP_CMD_LOOKUP;
  assign routed = op_p_i.kind inside {OP_LOOKUP, OP_CMD_LOOKUP, OP_PROBE, OP_WRITE};
  assign command_mask = key_mask('1, op_p_i.length);
  assign mask = is_lookup ? lookup_mask : command_mask;
  assign length = is_lookup ? matched_length : op_p_i.length;
  assign prefix = op_p_i.key & mask;

  // Hash the route tag
  assign message = {ByteWidth'(length), KeyFieldWidth'(prefix)};

  for (genvar hash_bit = 0; hash_bit < RouteHashWidth; hash_bit++) begin : g_hash
    assign route_crc[hash_bit] = ^(message & CrcMatrix[hash_bit]) ^ ZeroHash[hash_bit];
  end

  // Build the route request
  always_comb begin
    fields_d = '0;
    if (routed) begin
      fields_d.bucket[0]     = route_crc[RouteBucketWidth-1:0];
      fields_d.bucket[1]     = route_crc[RouteHashWidth-1:RouteBucketWidth];
      fields_d.prefix        = prefix;
      fields_d.length        = length;
      fields_d.default_route = default_i;
    end
    unique case (op_p_i.kind)
      OP_LOOKUP, OP_CMD_LOOKUP: fields_d.read = matched;
      OP_PROBE:                 fields_d.read = op_p_i.length != '0;
      OP_CLEAR:                 fields_d.row = op_p_i.row;
      default:                  ;
    endcase
  end

  // Register into R
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= OP_NONE;
    end else begin
      kind_q <= op_p_i.kind;
    end
  end

  tcms_clock_gate u_req_gate (
      .clk_i    (clk_i),
      .en_i     (op_valid),
      .test_en_i(test_en_i),
      .clk_o    (req_clk)
  );

  tcms_pipe_reg #(
      .T(req_fields_t)
  ) u_req (
      .clk_i(req_clk),
      .en_i (op_valid),
      .d_i  (fields_d),
      .q_o  (fields_q)
  );

  assign req_o.kind          = kind_q;
  assign req_o.row           = fields_q.row;
  assign req_o.read          = fields_q.read;
  assign req_o.bucket        = fields_q.bucket;
  assign req_o.prefix        = fields_q.prefix;
  assign req_o.length        = fields_q.length;
  assign req_o.default_route = fields_q.default_route;

  // Match checks
  `TCMS_ASSERT_INIT(
      RouteBits_A,
      RouteHashWidth <= CrcWidth && LengthWidth <= ByteWidth && LevelSpan * Levels == KeyWidth)
  `TCMS_ASSERT_KNOWN(KindKnown_A, op_p_i.kind)
  `TCMS_ASSERT(PrefixMasked_A, routed |-> prefix == key_mask(op_p_i.key, length))
  `TCMS_ASSERT(LookupLength_A, is_lookup |-> (length != '0) == matched)
  `TCMS_ASSERT(ReadLength_A, req_o.kind != OP_NONE && req_o.read |-> req_o.length != '0)
  `TCMS_ASSERT(
      ReadKind_A,
      req_o.kind != OP_NONE && req_o.read |-> req_o.kind inside {OP_LOOKUP, OP_CMD_LOOKUP, OP_PROBE})

endmodule

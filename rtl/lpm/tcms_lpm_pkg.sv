// LPM lookup types
package tcms_lpm_pkg;

  import tcms_lpm_cfg_pkg::*;

  // Fixed latency from acceptance to response
  localparam int unsigned Latency = 8;

  // Keys, lengths and levels
  localparam int unsigned LevelSpan = 4;
  localparam int unsigned LengthWidth = $clog2(KeyWidth + 1);
  localparam int unsigned LevelWidth = (Levels > 1) ? $clog2(Levels) : 1;
  localparam int unsigned OffsetWidth = 2;
  localparam int unsigned NibbleWidth = LevelSpan;
  localparam int unsigned StemWidth = KeyWidth - LevelSpan;
  localparam int unsigned BitmapWidth = 30;
  localparam int unsigned HashedLevels = Levels - DirectLevels;

  // Segments and ranges. Range fields are five bits in every build.
  localparam int unsigned SegmentWidth = (Segments > 1) ? $clog2(Segments) : 1;
  localparam int unsigned RangeWidth = 5;

  // Two banks per hashed table
  localparam int unsigned Banks = 2;
  localparam int unsigned SegmentBucketWidth = (SegmentBuckets > 1) ? $clog2(SegmentBuckets) : 1;
  localparam int unsigned SegmentWayWidth = (SegmentWays > 1) ? $clog2(SegmentWays) : 1;
  localparam int unsigned RouteBucketWidth = (RouteBuckets > 1) ? $clog2(RouteBuckets) : 1;
  localparam int unsigned RouteWayWidth = (RouteWays > 1) ? $clog2(RouteWays) : 1;

  // RAM words: 64-bit columns of two 32-bit halves, each entry on whole halves
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned ColumnWidth = 64;
  localparam int unsigned ColumnHalves = ColumnWidth / HalfWidth;
  localparam int unsigned NodeEntryWidth = 1 + StemWidth + BitmapWidth;
  localparam int unsigned NodeEntryHalves = (NodeEntryWidth + HalfWidth - 1) / HalfWidth;
  localparam int unsigned NodeBucketHalves = SegmentWays * NodeEntryHalves;
  localparam int unsigned NodeColumns = (NodeBucketHalves + ColumnHalves - 1) / ColumnHalves;
  localparam int unsigned RouteEntryWidth = 1 + KeyWidth + LengthWidth + NextHopWidth;
  localparam int unsigned RouteEntryHalves = (RouteEntryWidth + HalfWidth - 1) / HalfWidth;
  localparam int unsigned RouteBucketHalves = RouteWays * RouteEntryHalves;
  localparam int unsigned RouteColumns = (RouteBucketHalves + ColumnHalves - 1) / ColumnHalves;

  // Direct levels: two bitmaps per 64-bit word, level d has 2^(4d) bitmaps
  localparam int unsigned DirectWordsMax = (DirectLevels > 1) ? (1 << (LevelSpan * (DirectLevels - 1) - 1)) : 1;
  localparam int unsigned DirectAddrWidth = (DirectWordsMax > 1) ? $clog2(DirectWordsMax) : 1;

  // Clear sweep, one row of every tile per op
  localparam int unsigned TileWords = 128;
  localparam int unsigned RowWidth = $clog2(TileWords);

  // Hashes: reflected CRC-32 for nodes and CRC-32C for routes, both started
  // at all ones and inverted at the end, over the masked key in whole bytes,
  // least significant byte first, then one byte of level or length
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned KeyBytes = (KeyWidth + 7) / 8;
  localparam int unsigned HashInputWidth = 8 * KeyBytes + 8;
  localparam logic [CrcWidth-1:0] NodePoly = 32'hEDB88320;
  localparam logic [CrcWidth-1:0] RoutePoly = 32'h82F63B78;
  localparam logic [CrcWidth-1:0] CrcInit = 32'hFFFFFFFF;
  localparam logic [CrcWidth-1:0] CrcFinal = 32'hFFFFFFFF;

  // Registers
  localparam int unsigned RegWidth = 32;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned UpdateWaitWidth = 8;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned NodeCountWidth = 16;
  localparam int unsigned SegmentCountWidth = 12;
  localparam int unsigned RouteCountWidth = 16;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [LengthWidth-1:0] length_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [StemWidth-1:0] stem_t;
  typedef logic [BitmapWidth-1:0] bitmap_t;
  typedef logic [NextHopWidth-1:0] next_hop_t;
  typedef logic [SegmentWidth-1:0] segment_t;
  typedef logic [RangeWidth-1:0] range_field_t;
  typedef logic [SegmentBucketWidth-1:0] seg_bucket_t;
  typedef logic [SegmentWayWidth-1:0] seg_way_t;
  typedef logic [RouteBucketWidth-1:0] route_bucket_t;
  typedef logic [RouteWayWidth-1:0] route_way_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [CrcWidth-1:0] crc_t;
  typedef logic [HashInputWidth-1:0] hash_message_t;
  typedef logic [CrcWidth-1:0][HashInputWidth-1:0] crc_matrix_t;
  typedef logic [UpdateWaitWidth-1:0] update_wait_t;
  typedef logic [NodeCountWidth-1:0] node_count_t;
  typedef logic [SegmentCountWidth-1:0] segment_count_t;
  typedef logic [RouteCountWidth-1:0] route_count_t;
  typedef logic [NodeBucketHalves*HalfWidth-1:0] node_bucket_t;
  typedef logic [RouteBucketHalves*HalfWidth-1:0] route_bucket_word_t;

  // Ops in the pipeline
  typedef enum logic [2:0] {
    OP_NONE       = 3'd0,
    OP_LOOKUP     = 3'd1,
    OP_CMD_LOOKUP = 3'd2,
    OP_PROBE      = 3'd3,
    OP_WRITE      = 3'd4,
    OP_CLEAR      = 3'd5
  } op_kind_e;

  // Key and length of every op. A lookup carries its key, a probe or write
  // the command's key and length, a clear row its row.
  typedef struct packed {
    op_kind_e kind;
    key_t     key;
    length_t  length;
    row_t     row;
  } op_t;

  // Commands in CMD.OP
  typedef enum logic [2:0] {
    CMD_NONE   = 3'd0,
    CMD_INSERT = 3'd1,
    CMD_DELETE = 3'd2,
    CMD_FIND   = 3'd3,
    CMD_LOOKUP = 3'd4,
    CMD_CLEAR  = 3'd5
  } cmd_op_e;

  // Result codes in RESULT.CODE
  typedef enum logic [2:0] {
    RES_NONE      = 3'd0,
    RES_ADDED     = 3'd1,
    RES_REPLACED  = 3'd2,
    RES_FULL      = 3'd3,
    RES_DELETED   = 3'd4,
    RES_NOT_FOUND = 3'd5,
    RES_FOUND     = 3'd6,
    RES_DONE      = 3'd7
  } result_code_e;

  // Command from the registers to the engine, valid in its APB access cycle
  typedef struct packed {
    logic         valid;
    cmd_op_e      op;
    key_t         key;
    length_t      length;
    next_hop_t    next_hop;
    update_wait_t update_wait;
  } cmd_t;

  // Result of the last command
  typedef struct packed {
    result_code_e code;
    logic         hit;
    logic         is_default;
    length_t      length;
    next_hop_t    next_hop;
  } result_t;

  // Segment range of one level; a count of 0 owns nothing
  typedef struct packed {
    range_field_t first;
    range_field_t count;
  } level_range_t;

  // Hashes of one hashed level's stem, valid in stage H
  typedef struct packed {
    segment_t                segment;
    seg_bucket_t [Banks-1:0] bucket;
  } level_hash_t;

  // Hashes of a route tag, valid in stage R
  typedef route_bucket_t [Banks-1:0] route_hash_t;

  // Longest match of one level, valid in stage P
  typedef struct packed {
    logic    hit;
    offset_t offset;
  } level_match_t;

  // Result of one segment for the level that owns it, valid in stage P
  typedef struct packed {
    logic    hit;
    level_t  level;
    offset_t offset;
  } segment_result_t;

  // Stored entries. A node is named by its stem, the key's top 4j bits for
  // level j, kept as key bits [KeyWidth-1:4] with the bits below the stem 0.
  typedef struct packed {
    logic    valid;
    stem_t   stem;
    bitmap_t bitmap;
  } node_entry_t;

  typedef struct packed {
    logic      valid;
    key_t      prefix;
    length_t   length;
    next_hop_t next_hop;
  } route_entry_t;

  typedef struct packed {
    logic      valid;
    next_hop_t next_hop;
  } default_route_t;

  // What a probe found in its level's two node buckets, valid in stage P.
  // All zero from a segment that the probe did not read.
  typedef struct packed {
    logic [Banks-1:0][SegmentWays-1:0] ways_valid;
    logic                              hit;
    logic                              hit_bank;
    seg_way_t                          hit_way;
    bitmap_t                           bitmap;
  } node_probe_t;

  // Route request of stage R, from the match unit
  typedef struct packed {
    op_kind_e       kind;
    row_t           row;
    logic           read;
    route_hash_t    bucket;
    key_t           prefix;
    length_t        length;
    default_route_t default_route;
  } route_req_t;

  // Outcome of an op at the end of the pipeline, valid in cycle t + L
  typedef struct packed {
    op_kind_e                        kind;
    logic                            hit;
    logic                            is_default;
    length_t                         length;
    next_hop_t                       next_hop;
    logic [Banks-1:0][RouteWays-1:0] ways_valid;
    logic                            hit_bank;
    route_way_t                      hit_way;
  } route_result_t;

  // Table writes of the engine's write op, held steady while it is in flight
  typedef struct packed {
    logic           node_we;
    logic           node_bank;
    seg_way_t       node_way;
    node_entry_t    node_entry;
    logic           direct_we;
    bitmap_t        direct_bitmap;
    logic           default_we;
    default_route_t default_route;
    logic           route_we;
    logic           route_bank;
    route_way_t     route_way;
    route_entry_t   route_entry;
  } write_desc_t;

  // Level of a length 1..KeyWidth, and its offset in the level
  function automatic level_t length_level(length_t length);
    length_t below;
    below = length - 1'b1;
    return level_t'(below >> 2);
  endfunction

  function automatic offset_t length_offset(length_t length);
    return offset_t'(length - 1'b1);
  endfunction

  // Key cut to its top bits
  function automatic key_t key_mask(key_t key, length_t length);
    key_t mask;
    mask = '0;
    for (int unsigned b = 0; b < KeyWidth; b++) begin
      if (KeyWidth - b <= length) begin
        mask[b] = 1'b1;
      end
    end
    return key & mask;
  endfunction

  // Stem field of a key for level j
  function automatic stem_t key_stem(key_t key, level_t level);
    return stem_t'(key_mask(key, length_t'(LevelSpan * level)) >> LevelSpan);
  endfunction

  // The four key bits below the stem of level j
  function automatic logic [NibbleWidth-1:0] key_nibble(key_t key, level_t level);
    key_t shifted;
    shifted = key << (LevelSpan * level);
    return NibbleWidth'(shifted >> StemWidth);
  endfunction

  // Bitmap bit of a route at offset o whose next o + 1 key bits are v
  function automatic int unsigned bitmap_bit(offset_t offset, logic [NibbleWidth-1:0] nibble);
    int unsigned bits;
    int unsigned value;
    bits  = int'(offset) + 1;
    value = int'(nibble) >> (NibbleWidth - bits);
    return (1 << bits) - 2 + value;
  endfunction

  // Clock a reflected CRC register over a hash message, bit 0 first
  function automatic crc_t crc_shift(crc_t start, hash_message_t message, crc_t poly);
    crc_t crc;
    crc = start;
    for (int unsigned bit_index = 0; bit_index < HashInputWidth; bit_index++) begin
      crc = (crc >> 1) ^ (((crc[0] ^ message[bit_index]) == 1'b1) ? poly : '0);
    end
    return crc;
  endfunction

  // CRC bits as a linear function of the message, register started at zero
  function automatic crc_matrix_t crc_matrix(crc_t poly);
    crc_matrix_t matrix;
    crc_t column;
    matrix = '0;
    for (int unsigned message_bit = 0; message_bit < HashInputWidth; message_bit++) begin
      column = crc_shift('0, hash_message_t'(1) << message_bit, poly);
      for (int unsigned crc_bit = 0; crc_bit < CrcWidth; crc_bit++) begin
        matrix[crc_bit][message_bit] = column[crc_bit];
      end
    end
    return matrix;
  endfunction

  // CRC of the zero message, from the start value and the final inversion
  function automatic crc_t crc_zero(crc_t poly);
    return crc_shift(CrcInit, '0, poly) ^ CrcFinal;
  endfunction

endpackage

// LPM command engine testbench

module tb_tcms_lpm_engine;
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;

  localparam longint unsigned MaxCycles = 64'd40000000;
  localparam int unsigned ReportLimit = 20;
  localparam int unsigned SlotCount = 16;
  localparam int unsigned SweepCycles = ClearRows + Latency + 1;
  localparam int unsigned WriteStageR = 6;
  localparam int unsigned DefaultCommands = 3000;
  localparam int unsigned SolveTries = 256;

  // Deepest hashed level that owns a segment after reset
  localparam int unsigned DeepLevel = (DirectLevels + Segments - 1 < Levels - 1) ?
      DirectLevels + Segments - 1 : Levels - 1;

  // Lengths of filler routes, long enough for the solver to reach any bucket pair
  localparam int unsigned FillLow = (DirectLevels == 0) ? 1 : 2 * RouteBucketWidth + 4;
  localparam int unsigned FillHigh = (DirectLevels == 0) ? LevelSpan : LevelSpan * (DeepLevel + 1);

  // Longest length whose level is direct or owns a segment after reset
  localparam int unsigned OwnedHigh = LevelSpan * (DeepLevel + 1);

  // The formal build's route table is small enough to run out while nodes are filled
  localparam bit SmallRouteTable = (Banks * RouteBuckets * RouteWays <= 64);

  `include "tb_tcms_common.svh"

  typedef level_hash_t [Levels-1:0] level_hashes_t;

  typedef struct packed {
    logic    valid;
    level_t  level;
    stem_t   stem;
    bitmap_t bitmap;
  } model_node_t;

  typedef struct packed {
    key_t    key;
    length_t length;
  } route_ref_t;

  // One pipeline slot as the top would carry it
  typedef struct {
    op_t           op;
    level_hashes_t hash;
    node_probe_t   node;
    bitmap_t       direct;
    route_result_t route;
  } slot_t;

  // Outcome of one command by the specification
  typedef struct {
    cmd_t          cmd;
    result_t       result;
    logic          full;
    logic          not_found;
    logic          has_write;
    write_desc_t   write;
    int unsigned   level;
    int unsigned   segment;
    seg_bucket_t   node_bucket;
    route_bucket_t route_bucket;
    int unsigned   direct_index;
    int            node_delta;
    int            segment_delta;
    int            route_delta;
    logic          new_node;
    logic          full_route;
    logic          full_node;
    logic          full_range;
  } outcome_t;

  // Hash targets of a wanted route, -1 where free
  typedef struct {
    int unsigned length;
    int          node_bucket0;
    int          node_bucket1;
    int          route_bucket0;
    int          route_bucket1;
    bit          same_stem;
    key_t        stem_key;
    bit          new_stem;
  } want_t;

  typedef enum int {
    PhaseIdle,
    PhaseSweep,
    PhaseProbeWait,
    PhaseProbeFlight,
    PhaseWriteWait,
    PhaseWriteFlight,
    PhaseClear
  } phase_e;

  typedef enum int {
    LoadFull,
    LoadRandom,
    LoadScript
  } load_e;

  // Engine ports
  logic                          test_en;
  cmd_t                          cmd;
  level_range_t   [  Levels-1:0] ranges;
  logic                          ready;
  logic                          busy;
  result_t                       result;
  logic                          done;
  logic                          full;
  logic                          not_found;
  logic                          bubble;
  logic                          accept;
  logic                          op_valid;
  op_t                           op;
  logic                          hold;
  write_desc_t                   write;
  op_t                           op_h;
  level_hashes_t                 hash_h;
  op_t                           op_p;
  node_probe_t                   node_probe;
  bitmap_t                       direct_probe;
  route_result_t                 route_result;
  logic           [  Levels-1:0] level_active;
  node_count_t    [  Levels-1:0] node_counts;
  segment_count_t [Segments-1:0] segment_counts;
  route_count_t                  route_count;
  logic                          default_set;

  tcms_lpm_engine u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (test_en),
      .cmd_i           (cmd),
      .ranges_i        (ranges),
      .ready_o         (ready),
      .busy_o          (busy),
      .result_o        (result),
      .done_o          (done),
      .full_o          (full),
      .not_found_o     (not_found),
      .bubble_o        (bubble),
      .accept_i        (accept),
      .op_valid_o      (op_valid),
      .op_o            (op),
      .hold_o          (hold),
      .write_o         (write),
      .op_h_i          (op_h),
      .hash_h_i        (hash_h),
      .op_p_i          (op_p),
      .node_probe_i    (node_probe),
      .direct_probe_i  (direct_probe),
      .route_result_i  (route_result),
      .level_active_o  (level_active),
      .node_counts_o   (node_counts),
      .segment_counts_o(segment_counts),
      .route_count_o   (route_count),
      .default_set_o   (default_set)
  );

  tcms_tb_watchdog #(.Cycles(MaxCycles)) u_watchdog (.clk_i(clk));


  // Tables, hashes and insert rule of the specification, and the route solver
  class table_model;
    model_node_t node_table[Segments][Banks][SegmentBuckets][SegmentWays];
    route_entry_t route_table[Banks][RouteBuckets][RouteWays];
    bitmap_t direct_map[int unsigned];
    default_route_t default_route;
    int nodes[Levels];
    int segment_nodes[Segments];
    int routes;
    route_ref_t stored[$];
    level_range_t [Levels-1:0] level_ranges;
    int unsigned freed_nodes;
    string problems[$];

    // Route that the solver must not return
    logic avoid_valid;
    route_ref_t avoid;

    // Keys and hot buckets of the random stimulus
    key_t base_keys[8];
    int hot_route[2];
    int hot_node[2];
    int hot_other;

    function new();
      avoid_valid = 1'b0;
      freed_nodes = 0;
    endfunction

    // Keep a problem for the testbench to report
    function automatic void note(string text);
      problems.push_back(text);
    endfunction

    // Random values
    function automatic logic [255:0] random_bits();
      logic [255:0] value;
      for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
      return value;
    endfunction

    function automatic key_t random_key();
      logic [255:0] value;
      value = random_bits();
      return value[KeyWidth-1:0];
    endfunction

    function automatic next_hop_t random_next_hop();
      return next_hop_t'($urandom);
    endfunction

    function automatic op_t random_op(op_kind_e kind);
      logic [255:0] value;
      op_t          result_op;
      value          = random_bits();
      result_op      = value[$bits(op_t)-1:0];
      result_op.kind = kind;
      return result_op;
    endfunction

    function automatic level_hashes_t random_hashes();
      level_hashes_t value;
      logic [255:0] bits;
      for (int j = 0; j < Levels; j++) begin
        bits     = random_bits();
        value[j] = bits[$bits(level_hash_t)-1:0];
      end
      return value;
    endfunction

    function automatic slot_t none_slot(op_kind_e kind);
      slot_t         value;
      logic  [255:0] bits;
      value.op         = random_op(kind);
      value.hash       = random_hashes();
      bits             = random_bits();
      value.node       = bits[$bits(node_probe_t)-1:0];
      bits             = random_bits();
      value.direct     = bits[BitmapWidth-1:0];
      bits             = random_bits();
      value.route      = bits[$bits(route_result_t)-1:0];
      value.route.kind = kind;
      return value;
    endfunction

    // Keep the top bits of a route and randomize the rest
    function automatic key_t vary_low(key_t key, int unsigned length);
      key_t keep;
      keep = key_mask('1, length_t'(length));
      return (key & keep) | (random_key() & ~keep);
    endfunction

    // Reflected CRC over the masked key, least significant byte first, then one byte
    function automatic crc_t crc_message(crc_t poly, key_t masked, logic [7:0] last);
      crc_t       crc;
      logic [7:0] data;
      crc = CrcInit;
      for (int b = 0; b <= KeyBytes; b++) begin
        data = (b < KeyBytes) ? 8'(masked >> (8 * b)) : last;
        crc  = crc ^ crc_t'(data);
        for (int k = 0; k < 8; k++) crc = crc[0] ? ((crc >> 1) ^ poly) : (crc >> 1);
      end
      return crc ^ CrcFinal;
    endfunction

    function automatic crc_t node_crc(key_t key, int unsigned level);
      return crc_message(NodePoly, key_mask(key, length_t'(LevelSpan * level)), 8'(level));
    endfunction

    function automatic crc_t route_crc(key_t key, int unsigned length);
      return crc_message(RoutePoly, key_mask(key, length_t'(length)), 8'(length));
    endfunction

    // Node segment and buckets of a stem under the present ranges
    function automatic void node_location(key_t key, int unsigned level,
                                          output int unsigned segment, output seg_bucket_t bucket0,
                                          output seg_bucket_t bucket1);
      crc_t        c;
      int unsigned hash_bits;
      int          count;
      c         = node_crc(key, level);
      bucket0   = c[SegmentBucketWidth-1:0];
      bucket1   = c[2*SegmentBucketWidth-1:SegmentBucketWidth];
      hash_bits = int'((c >> (2 * SegmentBucketWidth)) & ((32'd1 << SegmentWidth) - 1));
      count     = int'(level_ranges[level].count);
      segment   = (int'(level_ranges[level].first) + (hash_bits & (count - 1))) % Segments;
    endfunction

    function automatic void route_location(key_t key, int unsigned length,
                                           output route_bucket_t bucket0,
                                           output route_bucket_t bucket1);
      crc_t c;
      c       = route_crc(key, length);
      bucket0 = c[RouteBucketWidth-1:0];
      bucket1 = c[2*RouteBucketWidth-1:RouteBucketWidth];
    endfunction

    function automatic level_hashes_t op_hashes(key_t key);
      level_hashes_t value;
      int unsigned   segment;
      seg_bucket_t   bucket0;
      seg_bucket_t   bucket1;
      value = random_hashes();
      for (int j = DirectLevels; j < Levels; j++) begin
        node_location(key, j, segment, bucket0, bucket1);
        value[j].segment   = segment_t'(segment);
        value[j].bucket[0] = bucket0;
        value[j].bucket[1] = bucket1;
      end
      return value;
    endfunction

    // Direct level bitmaps, keyed by level and stem
    function automatic int unsigned direct_index(key_t key, int unsigned level);
      key_t masked;
      if (level == 0) return 0;
      masked = key_mask(key, length_t'(LevelSpan * level));
      return (level << 16) | int'(masked >> (KeyWidth - LevelSpan * level));
    endfunction

    function automatic bitmap_t direct_get(key_t key, int unsigned level);
      int unsigned index;
      index = direct_index(key, level);
      return direct_map.exists(index) ? direct_map[index] : '0;
    endfunction

    function automatic int unsigned route_bit(key_t key, int unsigned length);
      int unsigned level;
      level = length_level(length_t'(length));
      return bitmap_bit(length_offset(length_t'(length)), key_nibble(key, level_t'(level)));
    endfunction

    // Table searches and bucket fill
    function automatic bit route_search(key_t key, int unsigned length, output logic bank,
                                        output route_way_t way, output next_hop_t next_hop);
      route_bucket_t bucket [Banks];
      key_t          prefix;
      route_entry_t  entry;
      route_location(key, length, bucket[0], bucket[1]);
      prefix   = key_mask(key, length_t'(length));
      bank     = 1'b0;
      way      = '0;
      next_hop = '0;
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < RouteWays; w++) begin
          entry = route_table[b][bucket[b]][w];
          if (entry.valid && entry.prefix == prefix && entry.length == length_t'(length)) begin
            bank     = 1'(b);
            way      = route_way_t'(w);
            next_hop = entry.next_hop;
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function automatic bit route_stored(key_t key, int unsigned length);
      logic       bank;
      route_way_t way;
      next_hop_t  next_hop;
      if (length == 0) return default_route.valid;
      return route_search(key, length, bank, way, next_hop);
    endfunction

    function automatic bit node_search(key_t key, int unsigned level, output logic bank,
                                       output seg_way_t way, output bitmap_t bitmap);
      int unsigned segment;
      seg_bucket_t bucket  [Banks];
      stem_t       stem;
      model_node_t entry;
      node_location(key, level, segment, bucket[0], bucket[1]);
      stem   = key_stem(key, level_t'(level));
      bank   = 1'b0;
      way    = '0;
      bitmap = '0;
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < SegmentWays; w++) begin
          entry = node_table[segment][b][bucket[b]][w];
          if (entry.valid && entry.level == level_t'(level) && entry.stem == stem) begin
            bank   = 1'(b);
            way    = seg_way_t'(w);
            bitmap = entry.bitmap;
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function automatic bit stem_stored(key_t key, int unsigned level);
      logic     bank;
      seg_way_t way;
      bitmap_t  bitmap;
      if (level < DirectLevels) return direct_get(key, level) != '0;
      return node_search(key, level, bank, way, bitmap);
    endfunction

    function automatic int unsigned route_fill(int unsigned bank, int unsigned bucket);
      int unsigned count;
      count = 0;
      for (int w = 0; w < RouteWays; w++) count += route_table[bank][bucket][w].valid;
      return count;
    endfunction

    function automatic int unsigned node_fill(int unsigned segment, int unsigned bank,
                                              int unsigned bucket);
      int unsigned count;
      count = 0;
      for (int w = 0; w < SegmentWays; w++) count += node_table[segment][bank][bucket][w].valid;
      return count;
    endfunction

    function automatic int unsigned route_free_way(int unsigned bank, int unsigned bucket);
      for (int w = 0; w < RouteWays; w++) if (!route_table[bank][bucket][w].valid) return w;
      return RouteWays;
    endfunction

    function automatic int unsigned node_free_way(int unsigned segment, int unsigned bank,
                                                  int unsigned bucket);
      for (int w = 0; w < SegmentWays; w++)
      if (!node_table[segment][bank][bucket][w].valid) return w;
      return SegmentWays;
    endfunction

    // Longest stored prefix of a key
    function automatic result_t lookup_answer(key_t key);
      result_t    answer;
      logic       bank;
      route_way_t way;
      next_hop_t  next_hop;
      answer      = '0;
      answer.code = RES_DONE;
      for (int n = KeyWidth; n >= 1; n--) begin
        if (route_search(key, n, bank, way, next_hop)) begin
          answer.hit      = 1'b1;
          answer.length   = length_t'(n);
          answer.next_hop = next_hop;
          return answer;
        end
      end
      if (default_route.valid) begin
        answer.hit        = 1'b1;
        answer.is_default = 1'b1;
        answer.next_hop   = default_route.next_hop;
      end
      return answer;
    endfunction

    // Start an outcome that changes nothing
    function automatic outcome_t empty_outcome(cmd_t command);
      outcome_t value;
      value.cmd           = command;
      value.result        = '0;
      value.full          = 1'b0;
      value.not_found     = 1'b0;
      value.has_write     = 1'b0;
      value.write         = '0;
      value.level         = 0;
      value.segment       = 0;
      value.node_bucket   = '0;
      value.route_bucket  = '0;
      value.direct_index  = 0;
      value.node_delta    = 0;
      value.segment_delta = 0;
      value.route_delta   = 0;
      value.new_node      = 1'b0;
      value.full_route    = 1'b0;
      value.full_node     = 1'b0;
      value.full_range    = 1'b0;
      return value;
    endfunction

    function automatic result_t hit_result(result_code_e code, int unsigned length,
                                           next_hop_t next_hop);
      result_t value;
      value          = '0;
      value.code     = code;
      value.hit      = 1'b1;
      value.length   = length_t'(length);
      value.next_hop = next_hop;
      return value;
    endfunction

    function automatic result_t code_result(result_code_e code);
      result_t value;
      value      = '0;
      value.code = code;
      return value;
    endfunction

    // Insert placement and results of the specification
    function automatic outcome_t predict_insert(cmd_t command);
      outcome_t      value;
      int unsigned   length;
      int unsigned   level;
      int unsigned   bit_index;
      key_t          prefix;
      logic          bank;
      route_way_t    way;
      next_hop_t     old_hop;
      route_bucket_t route_bucket[Banks];
      int unsigned   fill0;
      int unsigned   fill1;
      logic          node_bank;
      seg_way_t      node_way;
      bitmap_t       bitmap;
      int unsigned   segment;
      seg_bucket_t   node_bucket [Banks];
      bitmap_t       old_bitmap;

      value  = empty_outcome(command);
      length = int'(command.length);

      // Default route
      if (length == 0) begin
        value.has_write = 1'b1;
        value.write.default_we = 1'b1;
        value.write.default_route.valid = 1'b1;
        value.write.default_route.next_hop = command.next_hop;
        value.result = default_route.valid ? hit_result(RES_REPLACED, 0, default_route.next_hop) :
            code_result(RES_ADDED);
        return value;
      end

      level       = length_level(command.length);
      bit_index   = route_bit(command.key, length);
      prefix      = key_mask(command.key, command.length);
      value.level = level;

      // Stored route: new next hop in place
      if (route_search(command.key, length, bank, way, old_hop)) begin
        route_location(command.key, length, route_bucket[0], route_bucket[1]);
        value.has_write                  = 1'b1;
        value.write.route_we             = 1'b1;
        value.write.route_bank           = bank;
        value.write.route_way            = way;
        value.write.route_entry.valid    = 1'b1;
        value.write.route_entry.prefix   = prefix;
        value.write.route_entry.length   = command.length;
        value.write.route_entry.next_hop = command.next_hop;
        value.route_bucket               = route_bucket[bank];
        value.result                     = hit_result(RES_REPLACED, length, old_hop);
        return value;
      end

      // Route entry in the emptier bucket, bank 0 on a tie
      route_location(command.key, length, route_bucket[0], route_bucket[1]);
      fill0                            = route_fill(0, route_bucket[0]);
      fill1                            = route_fill(1, route_bucket[1]);
      value.full_route                 = (fill0 == RouteWays) && (fill1 == RouteWays);
      bank                             = (fill1 < fill0);
      value.write.route_we             = 1'b1;
      value.write.route_bank           = bank;
      value.write.route_way            = route_way_t'(route_free_way(bank, route_bucket[bank]));
      value.write.route_entry.valid    = 1'b1;
      value.write.route_entry.prefix   = prefix;
      value.write.route_entry.length   = command.length;
      value.write.route_entry.next_hop = command.next_hop;
      value.route_bucket               = route_bucket[bank];
      value.route_delta                = 1;

      // Level bitmap
      if (level < DirectLevels) begin
        old_bitmap                = direct_get(command.key, level);
        value.write.direct_we     = 1'b1;
        value.write.direct_bitmap = old_bitmap | (bitmap_t'(1) << bit_index);
        value.direct_index        = direct_index(command.key, level);
        value.node_delta          = (old_bitmap == '0);
      end else if (node_search(command.key, level, node_bank, node_way, bitmap)) begin
        node_location(command.key, level, segment, node_bucket[0], node_bucket[1]);
        value.write.node_we           = 1'b1;
        value.write.node_bank         = node_bank;
        value.write.node_way          = node_way;
        value.write.node_entry.valid  = 1'b1;
        value.write.node_entry.stem   = key_stem(command.key, level_t'(level));
        value.write.node_entry.bitmap = bitmap | (bitmap_t'(1) << bit_index);
        value.segment                 = segment;
        value.node_bucket             = node_bucket[node_bank];
      end else begin
        node_location(command.key, level, segment, node_bucket[0], node_bucket[1]);
        value.full_range = (level_ranges[level].count == 0);
        fill0 = node_fill(segment, 0, node_bucket[0]);
        fill1 = node_fill(segment, 1, node_bucket[1]);
        value.full_node = !value.full_range && (fill0 == SegmentWays) && (fill1 == SegmentWays);
        node_bank = (fill1 < fill0);
        value.write.node_we = 1'b1;
        value.write.node_bank = node_bank;
        value.write.node_way =
            seg_way_t'(node_free_way(segment, node_bank, node_bucket[node_bank]));
        value.write.node_entry.valid = 1'b1;
        value.write.node_entry.stem = key_stem(command.key, level_t'(level));
        value.write.node_entry.bitmap = bitmap_t'(1) << bit_index;
        value.segment = segment;
        value.node_bucket = node_bucket[node_bank];
        value.node_delta = 1;
        value.segment_delta = 1;
        value.new_node = 1'b1;
      end

      // Refuse with nothing written
      if (value.full_route || value.full_node || value.full_range) begin
        value.has_write     = 1'b0;
        value.write         = '0;
        value.node_delta    = 0;
        value.segment_delta = 0;
        value.route_delta   = 0;
        value.new_node      = 1'b0;
        value.full          = 1'b1;
        value.result        = code_result(RES_FULL);
        return value;
      end
      value.has_write = 1'b1;
      value.result    = code_result(RES_ADDED);
      return value;
    endfunction

    function automatic outcome_t predict_delete(cmd_t command);
      outcome_t      value;
      int unsigned   length;
      int unsigned   level;
      int unsigned   bit_index;
      logic          bank;
      route_way_t    way;
      next_hop_t     old_hop;
      route_bucket_t route_bucket[Banks];
      logic          node_bank;
      seg_way_t      node_way;
      bitmap_t       bitmap;
      bitmap_t       old_bitmap;
      int unsigned   segment;
      seg_bucket_t   node_bucket [Banks];

      value  = empty_outcome(command);
      length = int'(command.length);

      // Default route
      if (length == 0) begin
        if (!default_route.valid) begin
          value.not_found = 1'b1;
          value.result    = code_result(RES_NOT_FOUND);
          return value;
        end
        value.has_write        = 1'b1;
        value.write.default_we = 1'b1;
        value.result           = hit_result(RES_DELETED, 0, default_route.next_hop);
        return value;
      end

      if (!route_search(command.key, length, bank, way, old_hop)) begin
        value.not_found = 1'b1;
        value.result    = code_result(RES_NOT_FOUND);
        return value;
      end

      // Route entry freed
      level     = length_level(command.length);
      bit_index = route_bit(command.key, length);
      route_location(command.key, length, route_bucket[0], route_bucket[1]);
      value.level            = level;
      value.has_write        = 1'b1;
      value.write.route_we   = 1'b1;
      value.write.route_bank = bank;
      value.write.route_way  = way;
      value.route_bucket     = route_bucket[bank];
      value.route_delta      = -1;
      value.result           = hit_result(RES_DELETED, length, old_hop);

      // Bit cleared, node freed when its bitmap empties
      if (level < DirectLevels) begin
        old_bitmap                = direct_get(command.key, level);
        value.write.direct_we     = 1'b1;
        value.write.direct_bitmap = old_bitmap & ~(bitmap_t'(1) << bit_index);
        value.direct_index        = direct_index(command.key, level);
        value.node_delta          = (value.write.direct_bitmap == '0) ? -1 : 0;
      end else if (node_search(command.key, level, node_bank, node_way, bitmap)) begin
        node_location(command.key, level, segment, node_bucket[0], node_bucket[1]);
        bitmap                = bitmap & ~(bitmap_t'(1) << bit_index);
        value.write.node_we   = 1'b1;
        value.write.node_bank = node_bank;
        value.write.node_way  = node_way;
        value.segment         = segment;
        value.node_bucket     = node_bucket[node_bank];
        if (bitmap != '0) begin
          value.write.node_entry.valid  = 1'b1;
          value.write.node_entry.stem   = key_stem(command.key, level_t'(level));
          value.write.node_entry.bitmap = bitmap;
        end else begin
          value.node_delta    = -1;
          value.segment_delta = -1;
        end
      end else begin
        note("model: a stored route has no node");
      end
      return value;
    endfunction

    function automatic outcome_t predict_find(cmd_t command);
      outcome_t   value;
      logic       bank;
      route_way_t way;
      next_hop_t  next_hop;
      value = empty_outcome(command);
      if (command.length == 0 && default_route.valid) begin
        value.result = hit_result(RES_FOUND, 0, default_route.next_hop);
      end else if (command.length != 0 && route_search(
              command.key, int'(command.length), bank, way, next_hop
          )) begin
        value.result = hit_result(RES_FOUND, int'(command.length), next_hop);
      end else begin
        value.not_found = 1'b1;
        value.result    = code_result(RES_NOT_FOUND);
      end
      return value;
    endfunction

    function automatic outcome_t predict(cmd_t command);
      outcome_t value;
      value = empty_outcome(command);
      case (command.op)
        CMD_INSERT: value = predict_insert(command);
        CMD_DELETE: value = predict_delete(command);
        CMD_FIND:   value = predict_find(command);
        CMD_LOOKUP: value.result = lookup_answer(command.key);
        CMD_CLEAR:  value.result = code_result(RES_DONE);
        default:    note($sformatf("model: command %0d sent to the engine", command.op));
      endcase
      return value;
    endfunction

    // Empty every table
    function automatic void clear_tables();
      model_node_t  no_node;
      route_entry_t no_route;
      no_node  = '0;
      no_route = '0;
      foreach (node_table[s, b, i, w]) node_table[s][b][i][w] = no_node;
      foreach (route_table[b, i, w]) route_table[b][i][w] = no_route;
      direct_map.delete();
      default_route = '0;
      foreach (nodes[j]) nodes[j] = 0;
      foreach (segment_nodes[s]) segment_nodes[s] = 0;
      routes = 0;
      stored.delete();
    endfunction

    function automatic void reset_ranges();
      for (int j = 0; j < Levels; j++) begin
        level_ranges[j] = '0;
        if (j >= DirectLevels && j - DirectLevels < Segments) begin
          level_ranges[j].first = range_field_t'(j - DirectLevels);
          level_ranges[j].count = range_field_t'(1);
        end
      end
    endfunction

    // Apply a command's write when its op is in stage H
    function automatic void apply_outcome(outcome_t outcome);
      write_desc_t w;
      model_node_t entry;
      route_ref_t  route;
      w = outcome.write;
      if (w.route_we) route_table[w.route_bank][outcome.route_bucket][w.route_way] = w.route_entry;
      if (w.node_we) begin
        entry.valid = w.node_entry.valid;
        entry.level = level_t'(outcome.level);
        entry.stem = w.node_entry.stem;
        entry.bitmap = w.node_entry.bitmap;
        node_table[outcome.segment][w.node_bank][outcome.node_bucket][w.node_way] = entry;
      end
      if (w.direct_we) direct_map[outcome.direct_index] = w.direct_bitmap;
      if (w.default_we) default_route = w.default_route;
      nodes[outcome.level] += outcome.node_delta;
      segment_nodes[outcome.segment] += outcome.segment_delta;
      routes += outcome.route_delta;
      if (outcome.segment_delta < 0) freed_nodes++;

      // Keep the list of stored routes for the stimulus
      route.length = outcome.cmd.length;
      route.key    = key_mask(outcome.cmd.key, outcome.cmd.length);
      if (outcome.result.code == RES_ADDED) stored.push_back(route);
      if (outcome.result.code == RES_DELETED) begin
        foreach (stored[i]) begin
          if (stored[i] == route) begin
            stored.delete(i);
            break;
          end
        end
      end
    endfunction

    // Answer a probe or a command lookup from the tables, in stage H
    function automatic slot_t answer_probe(slot_t slot, logic [Levels-1:0] level_active);
      op_t                   probe;
      int unsigned           length;
      int unsigned           level;
      int unsigned           segment;
      seg_bucket_t           node_bucket  [Banks];
      route_bucket_t         route_bucket [Banks];
      model_node_t           entry;
      route_entry_t          route;
      result_t               answer;
      node_probe_t           node_answer;
      route_result_t         route_answer;
      logic          [255:0] bits;

      probe             = slot.op;
      route_answer      = '0;
      route_answer.kind = probe.kind;

      // Command lookup, answered as a port lookup
      if (probe.kind == OP_CMD_LOOKUP) begin
        answer                  = lookup_answer(probe.key);
        bits                    = random_bits();
        route_answer            = bits[$bits(route_result_t)-1:0];
        route_answer.kind       = probe.kind;
        route_answer.hit        = answer.hit;
        route_answer.is_default = answer.is_default;
        route_answer.length     = answer.length;
        route_answer.next_hop   = answer.next_hop;
        slot.route              = route_answer;
        return slot;
      end

      node_answer = '0;
      slot.direct = '0;
      length = int'(probe.length);

      // Default route from its register
      if (length == 0) begin
        route_answer.hit        = default_route.valid;
        route_answer.is_default = default_route.valid;
        route_answer.next_hop   = default_route.valid ? default_route.next_hop : '0;
        slot.node               = node_answer;
        slot.route              = route_answer;
        return slot;
      end

      // Level read only while it holds nodes
      level = length_level(probe.length);
      if (level < DirectLevels) begin
        if (level_active[level]) slot.direct = direct_get(probe.key, level);
      end else if (level_active[level] && level_ranges[level].count != 0) begin
        node_location(probe.key, level, segment, node_bucket[0], node_bucket[1]);
        for (int b = 0; b < Banks; b++) begin
          for (int w = 0; w < SegmentWays; w++) begin
            entry = node_table[segment][b][node_bucket[b]][w];
            node_answer.ways_valid[b][w] = entry.valid;
            if (entry.valid && entry.level == level_t'(level) && entry.stem == key_stem(
                    probe.key, level_t'(level)
                )) begin
              node_answer.hit      = 1'b1;
              node_answer.hit_bank = 1'(b);
              node_answer.hit_way  = seg_way_t'(w);
              node_answer.bitmap   = entry.bitmap;
            end
          end
        end
      end

      // Route table buckets and tag compare
      route_location(probe.key, length, route_bucket[0], route_bucket[1]);
      for (int b = 0; b < Banks; b++) begin
        for (int w = 0; w < RouteWays; w++) begin
          route = route_table[b][route_bucket[b]][w];
          route_answer.ways_valid[b][w] = route.valid;
          if (route.valid && route.length == probe.length && route.prefix == key_mask(
                  probe.key, probe.length
              )) begin
            route_answer.hit      = 1'b1;
            route_answer.length   = probe.length;
            route_answer.next_hop = route.next_hop;
            route_answer.hit_bank = 1'(b);
            route_answer.hit_way  = route_way_t'(w);
          end
        end
      end
      slot.node  = node_answer;
      slot.route = route_answer;
      return slot;
    endfunction

    // Solve for key bits that put a stem or a route into given buckets.
    // CRC is affine in the message, so the targets form a linear system over GF(2).
    function automatic bit solve_key(want_t wanted, output key_t key);
      logic        [63:0] rows     [ $];
      bit                 sums     [ $];
      int unsigned        pivots   [ $];
      logic        [63:0] row;
      logic        [63:0] unknowns;
      bit                 sum;
      crc_t               base;
      crc_t               columns  [64];
      int unsigned        width;
      int unsigned        level;
      int unsigned        rank;
      int                 found;
      int                 targets  [ 4];
      int unsigned        offsets  [ 4];
      bit                 is_node  [ 4];

      width = wanted.length;
      level = length_level(length_t'(wanted.length));

      // Fixed stem bits
      if (wanted.same_stem) begin
        for (int i = 0; i < LevelSpan * level; i++) begin
          rows.push_back(64'd1 << i);
          sums.push_back(wanted.stem_key[KeyWidth-1-i]);
        end
      end

      // Bucket targets of the node hash, when the level is hashed, and of the route hash
      targets = '{
          wanted.node_bucket0,
          wanted.node_bucket1,
          wanted.route_bucket0,
          wanted.route_bucket1
      };
      offsets = '{0, SegmentBucketWidth, 0, RouteBucketWidth};
      is_node = '{1'b1, 1'b1, 1'b0, 1'b0};
      for (int t = 0; t < 4; t++) begin
        if (targets[t] < 0 || (is_node[t] && level < DirectLevels)) continue;
        base = is_node[t] ? node_crc('0, level) : route_crc('0, wanted.length);
        for (int i = 0; i < width; i++) begin
          columns[i] = (is_node[t] ? node_crc(key_t'(1) << (KeyWidth - 1 - i), level) :
                        route_crc(key_t'(1) << (KeyWidth - 1 - i), wanted.length)) ^ base;
        end
        for (int p = 0; p < (is_node[t] ? SegmentBucketWidth : RouteBucketWidth); p++) begin
          row = '0;
          for (int i = 0; i < width; i++) row[i] = columns[i][offsets[t]+p];
          rows.push_back(row);
          sums.push_back(((targets[t] >> p) & 1) ^ base[offsets[t]+p]);
        end
      end

      // Reduce to row echelon form
      rank = 0;
      for (int col = 0; col < width && rank < rows.size(); col++) begin
        found = -1;
        for (int r = rank; r < rows.size(); r++) begin
          if (rows[r][col]) begin
            found = r;
            break;
          end
        end
        if (found < 0) continue;
        row = rows[found];
        rows[found] = rows[rank];
        rows[rank] = row;
        sum = sums[found];
        sums[found] = sums[rank];
        sums[rank] = sum;
        for (int r = 0; r < rows.size(); r++) begin
          if (r != rank && rows[r][col]) begin
            rows[r] = rows[r] ^ rows[rank];
            sums[r] = sums[r] ^ sums[rank];
          end
        end
        pivots.push_back(col);
        rank++;
      end
      for (int r = rank; r < rows.size(); r++) if (sums[r]) return 1'b0;

      // Pick the free unknowns at random, then the pivots
      unknowns = {$urandom, $urandom};
      foreach (pivots[r]) unknowns[pivots[r]] = 1'b0;
      foreach (pivots[r]) unknowns[pivots[r]] = sums[r] ^ (^(rows[r] & unknowns));
      key = random_key();
      for (int i = 0; i < width; i++) key[KeyWidth-1-i] = unknowns[i];
      return 1'b1;
    endfunction

    function automatic want_t any_route(int unsigned length);
      want_t wanted;
      wanted.length        = length;
      wanted.node_bucket0  = -1;
      wanted.node_bucket1  = -1;
      wanted.route_bucket0 = -1;
      wanted.route_bucket1 = -1;
      wanted.same_stem     = 1'b0;
      wanted.stem_key      = '0;
      wanted.new_stem      = 1'b0;
      return wanted;
    endfunction

    // Find a route that is not stored and meets the targets
    function automatic bit make_route(want_t wanted, output key_t key);
      int unsigned   level;
      int unsigned   segment;
      seg_bucket_t   node_bucket0;
      seg_bucket_t   node_bucket1;
      route_bucket_t route_bucket0;
      route_bucket_t route_bucket1;
      level = length_level(length_t'(wanted.length));
      for (int attempt = 0; attempt < SolveTries; attempt++) begin
        if (!solve_key(wanted, key)) return 1'b0;
        route_location(key, wanted.length, route_bucket0, route_bucket1);
        if ((wanted.route_bucket0 >= 0 && route_bucket0 != wanted.route_bucket0) ||
            (wanted.route_bucket1 >= 0 && route_bucket1 != wanted.route_bucket1)) begin
          note("solver: route buckets missed");
          return 1'b0;
        end
        if (route_stored(key, wanted.length)) continue;
        if (avoid_valid && avoid.length == length_t'(wanted.length) && avoid.key == key_mask(
                key, length_t'(wanted.length)
            )) begin
          continue;
        end
        if (wanted.new_stem && stem_stored(key, level)) continue;
        if (level >= DirectLevels) begin
          node_location(key, level, segment, node_bucket0, node_bucket1);
          if ((wanted.node_bucket0 >= 0 && node_bucket0 != wanted.node_bucket0) ||
              (wanted.node_bucket1 >= 0 && node_bucket1 != wanted.node_bucket1)) begin
            note("solver: node buckets missed");
            return 1'b0;
          end
        end
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Try the lengths of a range in random order
    function automatic bit make_route_in(want_t wanted, int unsigned low, int unsigned high,
                                         output key_t key, output int unsigned length);
      int unsigned lengths[$];
      for (int n = low; n <= high; n++) lengths.push_back(n);
      lengths.shuffle();
      foreach (lengths[i]) begin
        wanted.length = lengths[i];
        if (make_route(wanted, key)) begin
          length = lengths[i];
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Route buckets with room, for the formal build's small route table
    function automatic void roomy_route_pair(ref want_t wanted);
      int unsigned best;
      int unsigned fill;
      if (!SmallRouteTable) return;
      best = RouteWays + 1;
      for (int b0 = 0; b0 < RouteBuckets; b0++) begin
        for (int b1 = 0; b1 < RouteBuckets; b1++) begin
          fill = (route_fill(0, b0) < route_fill(1, b1)) ? route_fill(0, b0) : route_fill(1, b1);
          if (fill < best || (fill == best && $urandom_range(1))) begin
            best = fill;
            wanted.route_bucket0 = b0;
            wanted.route_bucket1 = b1;
          end
        end
      end
    endfunction

    function automatic int unsigned level_low(int unsigned level);
      return LevelSpan * level + 1;
    endfunction

    function automatic int unsigned level_high(int unsigned level);
      return LevelSpan * level + LevelSpan;
    endfunction

    function automatic void route_buckets(key_t key, int unsigned length, output int bucket0,
                                          output int bucket1);
      route_bucket_t route_bucket0;
      route_bucket_t route_bucket1;
      route_location(key, length, route_bucket0, route_bucket1);
      bucket0 = route_bucket0;
      bucket1 = route_bucket1;
    endfunction

    // Empty route bucket pair, with a second bank-1 bucket that is empty too
    function automatic void empty_route_pair(output int bucket0, output int bucket1,
                                             output int other1);
      for (int attempt = 0; attempt < 1000; attempt++) begin
        bucket0 = $urandom_range(RouteBuckets - 1);
        bucket1 = $urandom_range(RouteBuckets - 1);
        other1  = $urandom_range(RouteBuckets - 1);
        if (other1 != bucket1 && route_fill(
                0, bucket0
            ) == 0 && route_fill(
                1, bucket1
            ) == 0 && route_fill(
                1, other1
            ) == 0) begin
          return;
        end
      end
      note("setup: no empty route buckets");
    endfunction

    function automatic int unsigned hashed_segment(int unsigned level);
      return int'(level_ranges[level].first);
    endfunction

    function automatic void empty_node_pair(int unsigned level, output int bucket0,
                                            output int bucket1, output int other1);
      int unsigned segment;
      segment = hashed_segment(level);
      for (int attempt = 0; attempt < 1000; attempt++) begin
        bucket0 = $urandom_range(SegmentBuckets - 1);
        bucket1 = $urandom_range(SegmentBuckets - 1);
        other1  = $urandom_range(SegmentBuckets - 1);
        if (other1 != bucket1 && node_fill(
                segment, 0, bucket0
            ) == 0 && node_fill(
                segment, 1, bucket1
            ) == 0 && node_fill(
                segment, 1, other1
            ) == 0) begin
          return;
        end
      end
      note("setup: no empty node buckets");
    endfunction

    function automatic void random_route(output key_t key, output int unsigned length);
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 6) length = 0;
      else if (DirectLevels > 0 && choice < 30)
        length = $urandom_range(1, LevelSpan * DirectLevels);
      else length = $urandom_range(LevelSpan * DirectLevels + 1, KeyWidth);
      if ($urandom_range(1)) begin
        key = base_keys[$urandom_range(7)] ^ (random_key() >> $urandom_range(KeyWidth - 1));
      end else begin
        key = random_key();
      end
    endfunction

    // Route of a hot bucket pair, to reach full buckets in the large builds
    function automatic bit hot_route_key(output key_t key, output int unsigned length);
      want_t wanted;
      wanted = any_route(0);
      if ($urandom_range(1)) begin
        wanted.node_bucket0 = hot_node[0];
        wanted.node_bucket1 = $urandom_range(2) ? hot_node[1] : hot_other;
        wanted.new_stem     = 1'b1;
        return make_route_in(wanted, level_low(DeepLevel), level_high(DeepLevel), key, length);
      end
      wanted.route_bucket0 = hot_route[0];
      wanted.route_bucket1 = $urandom_range(2) ? hot_route[1] : hot_other % RouteBuckets;
      return make_route_in(wanted, FillLow, FillHigh, key, length);
    endfunction

    function automatic int unsigned random_wait();
      int unsigned choice;
      choice = $urandom_range(99);
      if (choice < 60) return $urandom_range(3);
      if (choice < 85) return $urandom_range(4, 20);
      if (choice < 98) return $urandom_range(21, 64);
      return 255;
    endfunction

    // Move an empty hashed level to free segments or to none
    function automatic void random_range();
      int unsigned level;
      int unsigned first;
      int unsigned count;
      bit          owned [Segments];
      bit          clash;
      level = $urandom_range(DirectLevels, Levels - 1);
      if (nodes[level] != 0 || level == DeepLevel) return;
      foreach (owned[s]) owned[s] = 1'b0;
      for (int j = DirectLevels; j < Levels; j++) begin
        if (j == level) continue;
        for (int s = 0; s < level_ranges[j].count; s++)
        owned[(level_ranges[j].first+s)%Segments] = 1'b1;
      end
      count = 1 << $urandom_range($clog2(Segments));
      if ($urandom_range(3) == 0) count = 0;
      first = $urandom_range(Segments - count);
      clash = 1'b0;
      for (int s = first; s < first + count; s++) clash |= owned[s];
      if (clash) return;
      for (int s = first; s < first + count; s++) begin
        if (segment_nodes[s] != 0) note("model: a free segment holds nodes");
      end
      level_ranges[level].first = range_field_t'(first);
      level_ranges[level].count = range_field_t'(count);
    endfunction

  endclass

  table_model      model;

  result_t         model_result;

  // Cycle state
  longint unsigned cycle;
  int              since_reset;
  logic            ready_q;
  logic            reset_hold;
  logic            lookup_valid;
  load_e           load;
  int unsigned     gap_percent;
  bit              free_cycle        [longint unsigned];
  slot_t           slots             [SlotCount];
  string           test_name;
  string           first_failure;

  // Command schedule of the model
  cmd_t            command_next;
  logic            command_request;
  logic            command_now;
  phase_e          phase;
  longint unsigned command_cycle;
  longint unsigned pending_from;
  longint unsigned probe_entry;
  longint unsigned write_entry;
  longint unsigned write_h_cycle;
  longint unsigned clear_h_cycle;
  logic            write_h_armed;
  logic            clear_h_armed;
  int unsigned     wait_cycles;
  outcome_t        outcome;
  outcome_t        last_outcome;
  int unsigned     command_count;

  // Expected outputs of the cycle
  logic            exp_entry;
  op_kind_e        exp_kind;
  int unsigned     exp_row;
  logic            exp_hold;
  logic            exp_bubble;
  logic            exp_busy;
  logic            exp_done;

  // Measurements of the last command at the ports
  longint unsigned busy_fall_cycle;
  logic            busy_fallen;
  int unsigned     command_bubbles;
  int unsigned     command_ready_low;

  // Statistics
  int unsigned     code_count        [        8];
  int unsigned     free_entries;
  int unsigned     bubble_entries;
  int unsigned     full_route_count;
  int unsigned     full_node_count;
  int unsigned     full_range_count;

  // Report a mismatch
  function automatic void fail(string text);
    errors++;
    if (errors == 1) first_failure = $sformatf("cycle %0d: %s", cycle, text);
    if (errors <= ReportLimit) $error("[cycle %0d] %s", cycle, text);
  endfunction

  // Report a test whose stimulus did not reach its corner
  function automatic void want(bit condition, string text);
    if (!condition) fail($sformatf("setup: %s", text));
  endfunction

  // Handshake rules of the engine ports
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy)
  else fail("done without busy");

  a_refusal_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    (full || not_found) |-> done && !(full && not_found))
  else fail("full or not found outside a completion");

  a_bubble_entry :
  assert property (@(posedge clk) disable iff (!rst_n) bubble |-> op_valid && !accept)
  else fail("bubble without an op entering");



































  // Everything that a reset of the block returns
  function automatic void reset_model();
    model.clear_tables();
    model.reset_ranges();
    model_result    = '0;
    phase           = PhaseSweep;
    command_request = 1'b0;
    write_h_armed   = 1'b0;
    clear_h_armed   = 1'b0;
    ready_q         = 1'b0;
    for (int i = 0; i < SlotCount; i++) slots[i] = model.none_slot(OP_NONE);
  endfunction



  function automatic int unsigned slot_index(int unsigned back);
    return int'((cycle + SlotCount - back) % SlotCount);
  endfunction

  function automatic string command_text(cmd_t command);
    return $sformatf(
        "op %0d key %h length %0d next hop %h wait %0d",
        command.op,
        command.key,
        command.length,
        command.next_hop,
        command.update_wait
    );
  endfunction

  function automatic bit lookup_wanted();
    case (load)
      LoadRandom: return $urandom_range(99) >= gap_percent;
      LoadScript: return !free_cycle.exists(cycle);
      default:    return 1'b1;
    endcase
  endfunction

  // Drive the inputs of the cycle
  task automatic drive_cycle();
    cmd_t          idle;
    slot_t         stage_h;
    slot_t         stage_p;
    slot_t         stage_o;
    logic  [255:0] bits;

    rst_n = !reset_hold;
    if (!rst_n) begin
      if (since_reset != -1) reset_model();
      since_reset = -1;
    end else begin
      since_reset++;
    end

    // Command in its access cycle, random fields otherwise
    bits        = model.random_bits();
    idle        = bits[$bits(cmd_t)-1:0];
    idle.valid  = 1'b0;
    command_now = 1'b0;
    cmd         = idle;
    if (rst_n && command_request) begin
      cmd             = command_next;
      command_now     = 1'b1;
      command_request = 1'b0;
    end

    // Lookups from the port while ready
    lookup_valid = lookup_wanted();
    accept       = rst_n && ready_q && lookup_valid;

    // Stage records of the ops that entered two, five and eight cycles ago
    stage_h      = slots[slot_index(2)];
    stage_p      = slots[slot_index(5)];
    stage_o      = slots[slot_index(Latency)];
    ranges       = model.level_ranges;
    op_h         = stage_h.op;
    hash_h       = stage_h.hash;
    op_p         = stage_p.op;
    node_probe   = stage_p.node;
    direct_probe = stage_p.direct;
    route_result = stage_o.route;
  endtask

  // Expected engine outputs of the cycle by the command schedule
  function automatic void expect_cycle();
    longint unsigned offset;
    exp_entry  = 1'b0;
    exp_kind   = OP_NONE;
    exp_row    = 0;
    exp_hold   = 1'b0;
    exp_bubble = 1'b0;
    exp_busy   = 1'b0;
    exp_done   = 1'b0;
    case (phase)
      PhaseSweep: begin
        exp_hold = since_reset < ClearRows;
        if (since_reset >= 1 && since_reset <= ClearRows) begin
          exp_entry = 1'b1;
          exp_kind  = OP_CLEAR;
          exp_row   = since_reset - 1;
        end
      end
      PhaseClear: begin
        offset   = cycle - command_cycle;
        exp_busy = 1'b1;
        exp_hold = offset >= 1 && offset <= ClearRows;
        if (offset >= 2 && offset <= ClearRows + 1) begin
          exp_entry = 1'b1;
          exp_kind  = OP_CLEAR;
          exp_row   = int'(offset - 2);
        end
        exp_done = offset == ClearRows + 1 + Latency;
      end
      PhaseProbeWait, PhaseWriteWait: begin
        exp_busy = 1'b1;
        if (!accept || cycle >= pending_from + wait_cycles + 1) begin
          exp_entry  = 1'b1;
          exp_bubble = cycle >= pending_from + wait_cycles + 1;
        end
        exp_hold = !exp_entry && cycle >= pending_from + wait_cycles;
        if (phase == PhaseWriteWait) exp_kind = OP_WRITE;
        else exp_kind = (outcome.cmd.op == CMD_LOOKUP) ? OP_CMD_LOOKUP : OP_PROBE;
      end
      PhaseProbeFlight: begin
        exp_busy = 1'b1;
        exp_done = !outcome.has_write && cycle == probe_entry + Latency;
      end
      PhaseWriteFlight: begin
        exp_busy = 1'b1;
        exp_done = cycle == write_entry + Latency;
      end
      default: ;
    endcase
  endfunction

  function automatic void check_op();
    cmd_t command;
    command = outcome.cmd;
    if (op.kind !== exp_kind) begin
      fail($sformatf("op kind %0d entered, expected %0d", op.kind, exp_kind));
      return;
    end
    case (exp_kind)
      OP_CLEAR: begin
        if (op.row !== row_t'(exp_row))
          fail($sformatf("clear row %0d, expected %0d", op.row, exp_row));
      end
      OP_CMD_LOOKUP: begin
        if (op.key !== command.key)
          fail($sformatf("lookup op key %h, expected %h", op.key, command.key));
      end
      default: begin
        if (op.length !== command.length || key_mask(
                op.key, command.length
            ) !== key_mask(
                command.key, command.length
            )) begin
          fail($sformatf(
               "op %0d carries key %h length %0d, command %s",
               op.kind,
               op.key,
               op.length,
               command_text(
                   command
               )
               ));
        end
      end
    endcase
  endfunction

  function automatic string write_difference(write_desc_t seen, write_desc_t wanted);
    string text;
    text = "";
    if (seen.node_we !== wanted.node_we) begin
      text = {text, $sformatf(" node_we %b", seen.node_we)};
    end else if (wanted.node_we && (seen.node_bank !== wanted.node_bank ||
                                    seen.node_way !== wanted.node_way ||
                                    seen.node_entry !== wanted.node_entry)) begin
      text = {
        text,
        $sformatf(
            " node bank %0d way %0d entry %h, expected bank %0d way %0d entry %h",
            seen.node_bank,
            seen.node_way,
            seen.node_entry,
            wanted.node_bank,
            wanted.node_way,
            wanted.node_entry
        )
      };
    end
    if (seen.direct_we !== wanted.direct_we) begin
      text = {text, $sformatf(" direct_we %b", seen.direct_we)};
    end else if (wanted.direct_we && seen.direct_bitmap !== wanted.direct_bitmap) begin
      text = {
        text, $sformatf(" direct bitmap %h, expected %h", seen.direct_bitmap, wanted.direct_bitmap)
      };
    end
    if (seen.default_we !== wanted.default_we) begin
      text = {text, $sformatf(" default_we %b", seen.default_we)};
    end else if (wanted.default_we &&
                 (seen.default_route.valid !== wanted.default_route.valid ||
                  (wanted.default_route.valid &&
                   seen.default_route.next_hop !== wanted.default_route.next_hop))) begin
      text = {
        text, $sformatf(" default route %h, expected %h", seen.default_route, wanted.default_route)
      };
    end
    if (seen.route_we !== wanted.route_we) begin
      text = {text, $sformatf(" route_we %b", seen.route_we)};
    end else if (wanted.route_we && (seen.route_bank !== wanted.route_bank ||
                                     seen.route_way !== wanted.route_way ||
                                     seen.route_entry !== wanted.route_entry)) begin
      text = {
        text,
        $sformatf(
            " route bank %0d way %0d entry %h, expected bank %0d way %0d entry %h",
            seen.route_bank,
            seen.route_way,
            seen.route_entry,
            wanted.route_bank,
            wanted.route_way,
            wanted.route_entry
        )
      };
    end
    return text;
  endfunction

  function automatic void check_counts();
    for (int j = 0; j < Levels; j++) begin
      if (node_counts[j] !== node_count_t'(model.nodes[j])) begin
        fail($sformatf(
             "node count of level %0d is %0d, expected %0d", j, node_counts[j], model.nodes[j]));
      end
      if (level_active[j] !== (model.nodes[j] != 0)) begin
        fail($sformatf("level %0d active %b with %0d nodes", j, level_active[j], model.nodes[j]));
      end
    end
    for (int s = 0; s < Segments; s++) begin
      if (segment_counts[s] !== segment_count_t'(model.segment_nodes[s])) begin
        fail($sformatf(
             "segment %0d count %0d, expected %0d", s, segment_counts[s], model.segment_nodes[s]));
      end
    end
    if (route_count !== route_count_t'(model.routes)) begin
      fail($sformatf("route count %0d, expected %0d", route_count, model.routes));
    end
    if (default_set !== model.default_route.valid) begin
      fail($sformatf("default set %b, expected %b", default_set, model.default_route.valid));
    end
  endfunction

  // Outputs while the reset is held
  function automatic void check_in_reset();
    if (ready !== 1'b0 || busy !== 1'b0 || done !== 1'b0 || full !== 1'b0 ||
        not_found !== 1'b0 || bubble !== 1'b0 || op_valid !== 1'b0) begin
      fail($sformatf(
           "in reset: ready %b busy %b done %b full %b not found %b bubble %b op valid %b",
           ready,
           busy,
           done,
           full,
           not_found,
           bubble,
           op_valid
           ));
    end
    if (result !== '0) fail($sformatf("in reset: result %h", result));
    check_counts();
  endfunction

  // Compare the engine's outputs with the model
  function automatic void check_cycle();
    logic  entered;
    logic  in_flight;
    string text;
    if (!rst_n) begin
      check_in_reset();
      return;
    end
    expect_cycle();

    // Op entry and the top's ready
    entered = op_valid && !accept;
    if (entered !== exp_entry) begin
      fail($sformatf(
           "op entry %b (valid %b accept %b), expected %b of kind %0d in phase %s",
           entered,
           op_valid,
           accept,
           exp_entry,
           exp_kind,
           phase.name()
           ));
    end else if (entered) begin
      check_op();
    end
    if (hold !== exp_hold)
      fail($sformatf("hold %b, expected %b in phase %s", hold, exp_hold, phase.name()));
    if (bubble !== exp_bubble) fail($sformatf("bubble %b, expected %b", bubble, exp_bubble));

    // Command status
    if (busy !== exp_busy)
      fail($sformatf("busy %b, expected %b in phase %s", busy, exp_busy, phase.name()));
    if (done !== exp_done || full !== (exp_done && outcome.full) ||
        not_found !== (exp_done && outcome.not_found)) begin
      fail($sformatf(
           "done %b full %b not found %b, expected %b %b %b (%s)",
           done,
           full,
           not_found,
           exp_done,
           exp_done && outcome.full,
           exp_done && outcome.not_found,
           command_text(
               outcome.cmd
           )
           ));
    end
    if (ready !== (since_reset >= SweepCycles)) begin
      fail($sformatf("ready %b in cycle %0d after reset", ready, since_reset));
    end
    if (result !== model_result) begin
      fail($sformatf(
           "result code %0d hit %b default %b length %0d next hop %h, expected %0d %b %b %0d %h",
           result.code,
           result.hit,
           result.is_default,
           result.length,
           result.next_hop,
           model_result.code,
           model_result.hit,
           model_result.is_default,
           model_result.length,
           model_result.next_hop
           ));
    end
    check_counts();

    // Write descriptor from the decision until the write op has passed stage R
    in_flight = phase == PhaseWriteFlight && cycle <= write_entry + WriteStageR;
    if (phase == PhaseWriteWait || in_flight) begin
      text = write_difference(write, outcome.write);
      if (text != "") fail($sformatf("write descriptor:%s (%s)", text, command_text(outcome.cmd)));
    end

    // Port measurements of the command
    if (phase != PhaseSweep && cycle > command_cycle) begin
      if (!busy_fallen && busy === 1'b0) begin
        busy_fallen     = 1'b1;
        busy_fall_cycle = cycle;
      end
      if (!busy_fallen) begin
        command_bubbles += (bubble === 1'b1);
        command_ready_low += !ready_q;
      end
    end
  endfunction

  function automatic void finish_command();
    model_result = outcome.result;
    last_outcome = outcome;
    code_count[outcome.result.code]++;
    full_route_count += outcome.full_route;
    full_node_count += outcome.full_node;
    full_range_count += outcome.full_range;
    phase = PhaseIdle;
  endfunction

  // Record the cycle's op, answer stage H and move the schedule on
  function automatic void advance_cycle();
    int unsigned index;
    int unsigned h_index;
    index   = slot_index(0);
    h_index = slot_index(2);
    if (!rst_n) begin
      slots[index] = model.none_slot(OP_NONE);
      ready_q      = 1'b0;
      return;
    end

    // Slot of the cycle: the engine's op, a lookup or nothing
    if (op_valid && !accept) begin
      slots[index]    = model.none_slot(op.kind);
      slots[index].op = op;
      if (op.kind inside {OP_PROBE, OP_WRITE, OP_CMD_LOOKUP})
        slots[index].hash = model.op_hashes(op.key);
    end else if (accept) begin
      slots[index] = model.none_slot(OP_LOOKUP);
    end else begin
      slots[index] = model.none_slot(OP_NONE);
    end

    // Probe answers with the level flags that stage H sees
    if (slots[h_index].op.kind inside {OP_PROBE, OP_CMD_LOOKUP}) begin
      slots[h_index] = model.answer_probe(slots[h_index], level_active);
    end

    // Table changes and counts when the write or row 0 is in stage H
    if (write_h_armed && cycle == write_h_cycle) begin
      model.apply_outcome(outcome);
      write_h_armed = 1'b0;
    end
    if (clear_h_armed && cycle == clear_h_cycle) begin
      model.clear_tables();
      clear_h_armed = 1'b0;
    end

    // Schedule of the command
    case (phase)
      PhaseSweep: begin
        if (since_reset >= SweepCycles - 1) phase = PhaseIdle;
      end
      PhaseIdle: begin
        if (command_now) begin
          outcome           = model.predict(cmd);
          command_cycle     = cycle;
          wait_cycles       = int'(cmd.update_wait);
          busy_fallen       = 1'b0;
          command_bubbles   = 0;
          command_ready_low = 0;
          command_count++;
          if (cmd.op == CMD_CLEAR) begin
            phase         = PhaseClear;
            clear_h_cycle = cycle + 4;
            clear_h_armed = 1'b1;
          end else begin
            phase        = PhaseProbeWait;
            pending_from = cycle + 1;
          end
        end
      end
      PhaseProbeWait: begin
        if (exp_entry) begin
          probe_entry = cycle;
          phase       = PhaseProbeFlight;
          if (exp_bubble) bubble_entries++;
          else free_entries++;
        end
      end
      PhaseProbeFlight: begin
        if (cycle == probe_entry + Latency) begin
          if (outcome.has_write) begin
            phase        = PhaseWriteWait;
            pending_from = cycle + 1;
          end else begin
            finish_command();
          end
        end
      end
      PhaseWriteWait: begin
        if (exp_entry) begin
          write_entry   = cycle;
          write_h_cycle = cycle + 2;
          write_h_armed = 1'b1;
          phase         = PhaseWriteFlight;
          if (exp_bubble) bubble_entries++;
          else free_entries++;
        end
      end
      PhaseWriteFlight: begin
        if (cycle == write_entry + Latency) finish_command();
      end
      PhaseClear: begin
        if (cycle == command_cycle + ClearRows + 1 + Latency) finish_command();
      end
      default: ;
    endcase

    // Ready register of the top
    ready_q = !hold;
  endfunction

  // Every cycle: drive after the falling edge, check before the rising edge
  event stepped;

  initial begin
    @(negedge clk);
    forever begin
      drive_cycle();
      #0.5;
      check_cycle();
      advance_cycle();
      report_problems();
      cycle++;
      ->stepped;
      @(negedge clk);
    end
  end

  // Report what the model found wrong in the stimulus or itself
  function automatic void report_problems();
    while (model.problems.size() > 0) fail(model.problems.pop_front());
  endfunction

  // Let one cycle pass
  task automatic step();
    @(stepped);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Reset the block for a number of cycles and run the sweep
  task automatic apply_reset(int unsigned cycles);
    reset_hold = 1'b1;
    idle((cycles == 0) ? 1 : cycles);
    reset_hold = 1'b0;
  endtask

  task automatic wait_idle();
    while (phase != PhaseIdle || command_request) step();
  endtask

  // Queue a command for the next cycle
  task automatic issue_command(cmd_op_e op_code, key_t key, int unsigned length,
                               next_hop_t next_hop, int unsigned wait_value);
    if (phase != PhaseIdle || command_request) begin
      fail("setup: command issued while the engine is busy");
      return;
    end
    command_next             = '0;
    command_next.valid       = 1'b1;
    command_next.op          = op_code;
    command_next.key         = key;
    command_next.length      = length_t'(length);
    command_next.next_hop    = next_hop;
    command_next.update_wait = update_wait_t'(wait_value);
    command_request          = 1'b1;
  endtask

  // Run one command to completion and return the model's result
  task automatic run_command(cmd_op_e op_code, key_t key, int unsigned length, next_hop_t next_hop,
                             int unsigned wait_value, output result_t outcome_result);
    wait_idle();
    issue_command(op_code, key, length, next_hop, wait_value);
    step();
    while (phase != PhaseIdle && since_reset >= 0) step();
    outcome_result = last_outcome.result;
  endtask

  // Run a command and check that the model gives the intended code
  task automatic expect_command(cmd_op_e op_code, key_t key, int unsigned length,
                                next_hop_t next_hop, result_code_e code);
    result_t outcome_result;
    run_command(op_code, key, length, next_hop, $urandom_range(3), outcome_result);
    want(outcome_result.code == code, $sformatf(
         "%s %0d gave code %0d, intended %0d",
         (op_code == CMD_INSERT) ? "insert" : "command",
         length,
         outcome_result.code,
         code
         ));
  endtask

  task automatic start_test();
    load        = LoadFull;
    gap_percent = 0;
    apply_reset(3);
    wait_idle();
  endtask








  // Insert a route with a new stem in a level, its node at the given buckets
  task automatic insert_stem(int unsigned level, int node_bucket0, int node_bucket1,
                             result_code_e code, output key_t key, output int unsigned length);
    want_t wanted;
    wanted              = model.any_route(0);
    wanted.node_bucket0 = node_bucket0;
    wanted.node_bucket1 = node_bucket1;
    wanted.new_stem     = 1'b1;
    model.roomy_route_pair(wanted);
    if (!model.make_route_in(
            wanted, model.level_low(level), model.level_high(level), key, length
        )) begin
      wanted.route_bucket0 = -1;
      wanted.route_bucket1 = -1;
      if (!model.make_route_in(
              wanted, model.level_low(level), model.level_high(level), key, length
          )) begin
        fail(
            $sformatf(
            "setup: no new stem in level %0d at buckets %0d, %0d", level, node_bucket0, node_bucket1
            ));
        return;
      end
    end
    expect_command(CMD_INSERT, model.vary_low(key, length), length, model.random_next_hop(), code);
  endtask

  // Insert a filler route at the given route buckets
  task automatic insert_route_at(int route_bucket0, int route_bucket1, result_code_e code,
                                 output key_t key, output int unsigned length);
    want_t wanted;
    wanted               = model.any_route(0);
    wanted.route_bucket0 = route_bucket0;
    wanted.route_bucket1 = route_bucket1;
    if (!model.make_route_in(wanted, FillLow, FillHigh, key, length)) begin
      fail($sformatf("setup: no route at buckets %0d, %0d", route_bucket0, route_bucket1));
      return;
    end
    expect_command(CMD_INSERT, model.vary_low(key, length), length, model.random_next_hop(), code);
  endtask

  // Check the placement that the model gave the last command
  task automatic want_node_place(bit bank, int unsigned way, bit new_node, string what);
    want(
        last_outcome.write.node_we && last_outcome.write.node_bank == bank &&
         last_outcome.write.node_way == way && last_outcome.new_node == new_node,
        $sformatf(
        "%s: node %s at bank %0d way %0d, intended %s at bank %0d way %0d",
        what,
        last_outcome.new_node ? "new" : "kept",
        last_outcome.write.node_bank,
        last_outcome.write.node_way,
        new_node ? "new" : "kept",
        bank,
        way
        ));
  endtask

  task automatic want_route_place(bit bank, int unsigned way, string what);
    want(
        last_outcome.write.route_we && last_outcome.write.route_bank == bank &&
         last_outcome.write.route_way == way,
        $sformatf(
        "%s: route at bank %0d way %0d, intended bank %0d way %0d",
        what,
        last_outcome.write.route_bank,
        last_outcome.write.route_way,
        bank,
        way
        ));
  endtask






  // Directed: new nodes and routes, the emptier bank and the tie rule
  task automatic test_insert();
    key_t        key;
    key_t        first_key;
    int unsigned length;
    int unsigned first_length;
    int          node0;
    int          node1;
    int          other1;
    int          route0;
    int          route1;
    want_t       wanted;

    start_test();
    $display("test %s: nodes in level %0d", test_name, DeepLevel);
    model.empty_node_pair(DeepLevel, node0, node1, other1);

    // First node of an empty level goes to bank 0 way 0
    insert_stem(DeepLevel, node0, node1, RES_ADDED, first_key, first_length);
    want_node_place(0, 0, 1, "first node");

    // Bank 0 bucket holds more, so bank 1
    insert_stem(DeepLevel, node0, other1, RES_ADDED, key, length);
    want_node_place(1, 0, 1, "node beside a fuller bank 0 bucket");
    insert_stem(DeepLevel, node0, node1, RES_ADDED, key, length);
    want_node_place(1, 0, 1, "node of the same buckets");

    // Equal buckets, so bank 0 at its lowest free way
    insert_stem(DeepLevel, node0, node1, RES_ADDED, key, length);
    want_node_place(0, 1, 1, "node on a tie");

    // A route under a stored stem rewrites its node
    wanted           = model.any_route(0);
    wanted.same_stem = 1'b1;
    wanted.stem_key  = first_key;
    if (!model.make_route_in(
            wanted, model.level_low(DeepLevel), model.level_high(DeepLevel), key, length
        )) begin
      fail("setup: no second route under the first stem");
    end else begin
      expect_command(CMD_INSERT, model.vary_low(key, length), length, model.random_next_hop(),
                     RES_ADDED);
      want_node_place(0, 0, 0, "route under a stored stem");
    end

    // Route table rules on a fresh table
    $display("test %s: routes", test_name);
    expect_command(CMD_CLEAR, '0, 0, '0, RES_DONE);
    model.empty_route_pair(route0, route1, other1);
    insert_route_at(route0, route1, RES_ADDED, key, length);
    want_route_place(0, 0, "first route");
    insert_route_at(route0, other1, RES_ADDED, key, length);
    want_route_place(1, 0, "route beside a fuller bank 0 bucket");
    insert_route_at(route0, route1, RES_ADDED, key, length);
    want_route_place(1, 0, "route of the same buckets");
    insert_route_at(route0, route1, RES_ADDED, key, length);
    want_route_place(0, 1, "route on a tie");

    // Default route and a direct level need no node
    expect_command(CMD_INSERT, model.random_key(), 0, model.random_next_hop(), RES_ADDED);
    if (DirectLevels > 0) begin
      expect_command(CMD_INSERT, model.random_key(), $urandom_range(1, LevelSpan * DirectLevels),
                     model.random_next_hop(), RES_ADDED);
      want(last_outcome.write.direct_we && !last_outcome.write.node_we, "direct insert");
    end
  endtask

  // Directed: lowest free way below valid ways, in route and node buckets
  task automatic test_lowest_way();
    key_t        keys           [$];
    int unsigned lengths        [$];
    key_t        key;
    int unsigned length;
    int          bucket0;
    int          bucket1;
    int          other1;
    int unsigned count;
    result_t     outcome_result;

    start_test();
    count = (2 * RouteWays < 6) ? 2 * RouteWays : 6;
    $display("test %s: %0d routes in one bucket pair", test_name, count);
    model.empty_route_pair(bucket0, bucket1, other1);
    for (int i = 0; i < count; i++) begin
      insert_route_at(bucket0, bucket1, RES_ADDED, key, length);
      want_route_place(i % 2, i / 2, "alternating fill");
      keys.push_back(key);
      lengths.push_back(length);
    end

    // Holes at way 0 and, with enough ways, way 2 of bank 0
    run_command(CMD_DELETE, model.vary_low(keys[0], lengths[0]), lengths[0],
                model.random_next_hop(), 1, outcome_result);
    want(outcome_result.code == RES_DELETED, "delete of way 0");
    if (count == 6) begin
      run_command(CMD_DELETE, keys[4], lengths[4], '0, 0, outcome_result);
      want(outcome_result.code == RES_DELETED, "delete of way 2");
    end
    insert_route_at(bucket0, bucket1, RES_ADDED, key, length);
    want_route_place(0, 0, "hole below a valid way");
    if (count == 6) begin
      insert_route_at(bucket0, bucket1, RES_ADDED, key, length);
      want_route_place(0, 2, "second hole");
      insert_route_at(bucket0, bucket1, RES_ADDED, key, length);
      want_route_place(0, 3, "tie after the holes");
    end

    // Node buckets: a freed node leaves a hole
    $display("test %s: %0d nodes in one bucket pair of level %0d", test_name, count, DeepLevel);
    expect_command(CMD_CLEAR, '0, 0, '0, RES_DONE);
    keys.delete();
    lengths.delete();
    count = (2 * SegmentWays < 6) ? 2 * SegmentWays : 6;
    model.empty_node_pair(DeepLevel, bucket0, bucket1, other1);
    for (int i = 0; i < count; i++) begin
      insert_stem(DeepLevel, bucket0, bucket1, RES_ADDED, key, length);
      want_node_place(i % 2, i / 2, 1, "alternating nodes");
      keys.push_back(key);
      lengths.push_back(length);
    end
    run_command(CMD_DELETE, keys[0], lengths[0], '0, 2, outcome_result);
    want(outcome_result.code == RES_DELETED && last_outcome.segment_delta == -1, "node freed");
    insert_stem(DeepLevel, bucket0, bucket1, RES_ADDED, key, length);
    want_node_place(0, 0, 1, "node hole below a valid way");
  endtask

  // Fill bank 0 at bucket0 and bank 1 at bucket1 of a level's segment
  task automatic fill_node_pair(int unsigned level, int bucket0, int bucket1, int other1,
                                output key_t filled[$], output int unsigned filled_lengths[$]);
    key_t        key;
    int unsigned length;
    filled.delete();
    filled_lengths.delete();
    for (int i = 0; i < 2 * SegmentWays - 1; i++) begin
      insert_stem(level, bucket0, other1, RES_ADDED, key, length);
      filled.push_back(key);
      filled_lengths.push_back(length);
    end
    for (int i = 0; i < SegmentWays; i++) begin
      insert_stem(level, bucket0, bucket1, RES_ADDED, key, length);
      want(last_outcome.write.node_bank == 1, "bank 1 fill");
      filled.push_back(key);
      filled_lengths.push_back(length);
    end
    want(model.node_fill(model.hashed_segment(level), 0, bucket0) == SegmentWays && model.node_fill(
         model.hashed_segment(level), 1, bucket1) == SegmentWays, "node buckets full");
  endtask

  // Directed: both node buckets full
  task automatic test_node_full();
    key_t        filled         [$];
    int unsigned filled_lengths [$];
    key_t        key;
    key_t        refused;
    int unsigned length;
    int unsigned refused_length;
    int          bucket0;
    int          bucket1;
    int          other1;
    want_t       wanted;
    result_t     outcome_result;

    start_test();
    $display("test %s: filling node buckets of level %0d", test_name, DeepLevel);
    model.empty_node_pair(DeepLevel, bucket0, bucket1, other1);
    fill_node_pair(DeepLevel, bucket0, bucket1, other1, filled, filled_lengths);

    // A new stem of the full buckets is refused
    insert_stem(DeepLevel, bucket0, bucket1, RES_FULL, refused, refused_length);
    want(last_outcome.full_node && !last_outcome.full_route, "refused for the node");
    run_command(CMD_FIND, refused, refused_length, '0, 0, outcome_result);
    want(outcome_result.code == RES_NOT_FOUND, "refused route absent");
    run_command(CMD_DELETE, refused, refused_length, '0, 5, outcome_result);
    want(outcome_result.code == RES_NOT_FOUND, "refused route not deleted");

    // Routes under stored stems still go in, and replace is never refused
    wanted           = model.any_route(0);
    wanted.same_stem = 1'b1;
    wanted.stem_key  = filled[filled.size()-1];
    model.roomy_route_pair(wanted);
    if (!model.make_route_in(
            wanted, model.level_low(DeepLevel), model.level_high(DeepLevel), key, length
        )) begin
      fail("setup: no route under a stored stem");
    end else begin
      expect_command(CMD_INSERT, key, length, model.random_next_hop(), RES_ADDED);
      want(!last_outcome.new_node && last_outcome.write.node_bank == 1,
           "route under a full bucket");
      expect_command(CMD_INSERT, model.vary_low(key, length), length, model.random_next_hop(),
                     RES_REPLACED);
      expect_command(CMD_DELETE, key, length, '0, RES_DELETED);
    end

    // Free one node of bank 1 and the refused stem goes in there
    run_command(CMD_DELETE, filled[filled.size()-1], filled_lengths[filled.size()-1], '0, 0,
                outcome_result);
    want(outcome_result.code == RES_DELETED && last_outcome.segment_delta == -1, "node freed");
    run_command(CMD_INSERT, refused, refused_length, model.random_next_hop(), 3, outcome_result);
    want(
        outcome_result.code == RES_ADDED && last_outcome.write.node_bank == 1 &&
         last_outcome.write.node_way == SegmentWays - 1,
        "refused stem placed after the free");
  endtask

  // Directed: a level that owns no segment, and levels that own several
  task automatic test_range_empty();
    key_t        keys           [$];
    int unsigned lengths        [$];
    key_t        key;
    int unsigned length;
    int unsigned level;
    int unsigned count;
    int unsigned used;
    result_t     outcome_result;

    start_test();

    // Give the deepest level every segment, and the other levels none
    count = 1;
    while (count * 2 <= Segments) count = count * 2;
    for (int j = DirectLevels; j < Levels; j++) model.level_ranges[j] = '0;
    model.level_ranges[DeepLevel].count = range_field_t'(count);
    idle(1);
    $display("test %s: level %0d owns %0d segments", test_name, DeepLevel, count);

    // Another hashed level refuses every new node
    level = (DeepLevel > DirectLevels) ? DirectLevels + (DeepLevel - DirectLevels) / 2 : Levels - 1;
    if (level == DeepLevel) level = Levels - 1;
    insert_stem(level, -1, -1, RES_FULL, key, length);
    want(last_outcome.full_range, "refused for the range");

    // Stems spread over the owned segments
    for (int i = 0; i < (SmallRouteTable ? 6 : 6 * count); i++) begin
      insert_stem(DeepLevel, -1, -1, RES_ADDED, key, length);
      keys.push_back(key);
      lengths.push_back(length);
      used = 0;
      for (int s = 0; s < Segments; s++) used += (model.segment_nodes[s] != 0);
      if (SmallRouteTable && i >= 3 && used >= 2) break;
    end
    want(count == 1 || used >= 2, $sformatf("nodes in %0d segments", used));

    // Empty the level, then hand its segments back
    foreach (keys[i]) begin
      run_command(CMD_DELETE, keys[i], lengths[i], '0, $urandom_range(2), outcome_result);
      want(outcome_result.code == RES_DELETED, "delete of a spread stem");
    end
    want(model.nodes[DeepLevel] == 0, "level empty again");
    model.reset_ranges();
    idle(1);
    insert_stem(level, -1, -1, RES_ADDED, key, length);
    insert_stem(DeepLevel, -1, -1, RES_ADDED, key, length);

    // The formal build's level 2 owns no segment after reset
    if (Levels - DirectLevels > Segments) begin
      insert_stem(Levels - 1, -1, -1, RES_FULL, key, length);
      want(last_outcome.full_range, "level without a segment after reset");
    end
  endtask

  // Fill bank 0 at bucket0 and bank 1 at bucket1 of the route table
  task automatic fill_route_pair(int bucket0, int bucket1, int other1, output key_t filled[$],
                                 output int unsigned filled_lengths[$]);
    key_t        key;
    int unsigned length;
    filled.delete();
    filled_lengths.delete();
    for (int i = 0; i < 2 * RouteWays - 1; i++) begin
      insert_route_at(bucket0, other1, RES_ADDED, key, length);
      filled.push_back(key);
      filled_lengths.push_back(length);
    end
    for (int i = 0; i < RouteWays; i++) begin
      insert_route_at(bucket0, bucket1, RES_ADDED, key, length);
      want(last_outcome.write.route_bank == 1, "bank 1 route fill");
      filled.push_back(key);
      filled_lengths.push_back(length);
    end
    want(model.route_fill(0, bucket0) == RouteWays && model.route_fill(1, bucket1) == RouteWays,
         "route buckets full");
  endtask

  // Directed: both route buckets full
  task automatic test_route_full();
    key_t        filled         [$];
    int unsigned filled_lengths [$];
    key_t        target;
    key_t        key;
    int unsigned target_length;
    int unsigned length;
    int          bucket0;
    int          bucket1;
    int          other1;
    want_t       wanted;
    result_t     outcome_result;

    start_test();

    // Target route first: a direct one where the build has direct levels
    if (DirectLevels > 0)
      target_length = $urandom_range(LevelSpan * DirectLevels / 2 + 1, LevelSpan * DirectLevels);
    else target_length = $urandom_range(FillLow, FillHigh);
    target = model.random_key();
    model.route_buckets(target, target_length, bucket0, bucket1);
    do other1 = $urandom_range(RouteBuckets - 1); while (other1 == bucket1);
    $display("test %s: route buckets %0d and %0d for a route of length %0d", test_name, bucket0,
             bucket1, target_length);
    model.avoid_valid  = 1'b1;
    model.avoid.key    = key_mask(target, length_t'(target_length));
    model.avoid.length = length_t'(target_length);
    fill_route_pair(bucket0, bucket1, other1, filled, filled_lengths);

    expect_command(CMD_INSERT, target, target_length, model.random_next_hop(), RES_FULL);
    want(last_outcome.full_route, "refused for the route table");
    expect_command(CMD_FIND, target, target_length, '0, RES_NOT_FOUND);

    // A hashed-level route of the same buckets is refused too
    wanted               = model.any_route(0);
    wanted.route_bucket0 = bucket0;
    wanted.route_bucket1 = bucket1;
    if (model.make_route_in(wanted, FillLow, FillHigh, key, length)) begin
      expect_command(CMD_INSERT, key, length, model.random_next_hop(), RES_FULL);
    end else begin
      $display("test %s: no second route of these buckets, so only one refusal is run", test_name);
    end
    model.avoid_valid = 1'b0;

    // Replace and the default route are never refused
    expect_command(CMD_INSERT, model.vary_low(filled[0], filled_lengths[0]), filled_lengths[0],
                   model.random_next_hop(), RES_REPLACED);
    expect_command(CMD_INSERT, filled[filled.size()-1], filled_lengths[filled.size()-1],
                   model.random_next_hop(), RES_REPLACED);
    want(last_outcome.write.route_bank == 1, "replace in bank 1");
    expect_command(CMD_INSERT, model.random_key(), 0, model.random_next_hop(), RES_ADDED);

    // A delete in bank 0 makes room at that way
    run_command(CMD_DELETE, filled[2], filled_lengths[2], '0, 1, outcome_result);
    want(
        outcome_result.code == RES_DELETED && last_outcome.write.route_bank == 0 &&
         last_outcome.write.route_way == 1,
        "delete of bank 0 way 1");
    expect_command(CMD_INSERT, target, target_length, model.random_next_hop(), RES_ADDED);
    want_route_place(0, 1, "target after the delete");
    expect_command(CMD_FIND, model.vary_low(target, target_length), target_length, '0, RES_FOUND);
  endtask

  // Routes at fixed places for replace and delete: bank 1 way 1 and friends
  task automatic place_four(output key_t keys[$], output int unsigned lengths[$]);
    key_t        key;
    int unsigned length;
    int          bucket0;
    int          bucket1;
    int          other1;
    keys.delete();
    lengths.delete();
    model.empty_route_pair(bucket0, bucket1, other1);
    for (int i = 0; i < 4; i++) begin
      insert_route_at(bucket0, bucket1, RES_ADDED, key, length);
      keys.push_back(key);
      lengths.push_back(length);
    end
  endtask

  // Directed: replace keeps the place and reports the old next hop
  task automatic test_replace();
    key_t        keys           [$];
    int unsigned lengths        [$];
    key_t        key;
    int unsigned length;
    next_hop_t   hops           [3];
    result_t     outcome_result;

    start_test();
    $display("test %s: replace in a hashed level, bank 1 way 1, a direct level and default",
             test_name);
    foreach (hops[i]) hops[i] = model.random_next_hop();

    // Hashed level
    insert_stem(DeepLevel, -1, -1, RES_ADDED, key, length);
    run_command(CMD_INSERT, model.vary_low(key, length), length, hops[1], 0, outcome_result);
    want(outcome_result.code == RES_REPLACED, "first replace");
    want(!last_outcome.write.node_we && !last_outcome.write.direct_we, "replace writes no node");
    run_command(CMD_INSERT, model.vary_low(key, length), length, hops[2], 1, outcome_result);
    want(outcome_result.next_hop == hops[1], "second replace reports the first");
    run_command(CMD_FIND, key, length, '0, 0, outcome_result);
    want(outcome_result.code == RES_FOUND && outcome_result.next_hop == hops[2], "find new hop");

    // Route at bank 1 way 1
    place_four(keys, lengths);
    expect_command(CMD_INSERT, keys[3], lengths[3], model.random_next_hop(), RES_REPLACED);
    want_route_place(1, 1, "replace at bank 1 way 1");
    expect_command(CMD_INSERT, keys[2], lengths[2], model.random_next_hop(), RES_REPLACED);
    want_route_place(0, 1, "replace at bank 0 way 1");

    // Direct level
    if (DirectLevels > 0) begin
      key    = model.random_key();
      length = $urandom_range(1, LevelSpan * DirectLevels);
      expect_command(CMD_INSERT, key, length, hops[0], RES_ADDED);
      expect_command(CMD_INSERT, model.vary_low(key, length), length, hops[1], RES_REPLACED);
      want(!last_outcome.write.direct_we, "direct replace writes no bitmap");
    end

    // Default route
    expect_command(CMD_INSERT, model.random_key(), 0, hops[0], RES_ADDED);
    expect_command(CMD_INSERT, model.random_key(), 0, hops[1], RES_REPLACED);
    want(last_outcome.result.next_hop == hops[0], "default replace reports the old hop");
  endtask

  // Directed: delete that keeps a node, that frees it, and delete of what is not there
  task automatic test_delete();
    key_t        keys           [$];
    int unsigned lengths        [$];
    key_t        first;
    key_t        second;
    key_t        key;
    int unsigned first_length;
    int unsigned second_length;
    int unsigned length;
    int unsigned level;
    want_t       wanted;
    result_t     outcome_result;

    start_test();
    $display("test %s: two routes under one stem of level %0d", test_name, DeepLevel);
    insert_stem(DeepLevel, -1, -1, RES_ADDED, first, first_length);
    wanted           = model.any_route(0);
    wanted.same_stem = 1'b1;
    wanted.stem_key  = first;
    model.roomy_route_pair(wanted);
    if (!model.make_route_in(
            wanted, model.level_low(DeepLevel), model.level_high(DeepLevel), second, second_length
        )) begin
      fail("setup: no second route under the stem");
      return;
    end
    expect_command(CMD_INSERT, second, second_length, model.random_next_hop(), RES_ADDED);

    // Not found: same stem and another bit, another stem, another length
    wanted.route_bucket0 = -1;
    wanted.route_bucket1 = -1;
    if (model.make_route_in(
            wanted, model.level_low(DeepLevel), model.level_high(DeepLevel), key, length
        )) begin
      expect_command(CMD_DELETE, key, length, '0, RES_NOT_FOUND);
    end
    wanted = model.any_route(0);
    wanted.new_stem = 1'b1;
    if (model.make_route_in(
            wanted, model.level_low(DeepLevel), model.level_high(DeepLevel), key, length
        )) begin
      expect_command(CMD_DELETE, key, length, '0, RES_NOT_FOUND);
    end
    length = (first_length > 1) ? first_length - 1 : first_length + 1;
    if (!model.route_stored(first, length))
      expect_command(CMD_DELETE, first, length, '0, RES_NOT_FOUND);
    expect_command(CMD_DELETE, model.random_key(), 0, '0, RES_NOT_FOUND);
    if (DirectLevels > 0) begin
      expect_command(CMD_DELETE, model.random_key(), $urandom_range(1, LevelSpan * DirectLevels),
                     '0, RES_NOT_FOUND);
    end

    // Delete that keeps the node
    expect_command(CMD_DELETE, model.vary_low(first, first_length), first_length,
                   model.random_next_hop(), RES_DELETED);
    want(
        last_outcome.write.node_we && last_outcome.write.node_entry.valid &&
         last_outcome.node_delta == 0,
        "node kept");
    expect_command(CMD_FIND, first, first_length, '0, RES_NOT_FOUND);

    // Delete that frees the node and empties the level
    expect_command(CMD_DELETE, second, second_length, '0, RES_DELETED);
    want(
        last_outcome.write.node_we && last_outcome.write.node_entry == '0 &&
         last_outcome.node_delta == -1 && model.nodes[DeepLevel] == 0,
        "node freed");
    expect_command(CMD_DELETE, second, second_length, '0, RES_NOT_FOUND);

    // Deletes at bank 1 way 1 and bank 0 way 1
    place_four(keys, lengths);
    expect_command(CMD_DELETE, keys[3], lengths[3], '0, RES_DELETED);
    want_route_place(1, 1, "delete at bank 1 way 1");
    expect_command(CMD_DELETE, keys[2], lengths[2], '0, RES_DELETED);
    want_route_place(0, 1, "delete at bank 0 way 1");

    // A level that another stem keeps active
    level = model.nodes[DeepLevel];
    insert_stem(DeepLevel, -1, -1, RES_ADDED, first, first_length);
    insert_stem(DeepLevel, -1, -1, RES_ADDED, second, second_length);
    expect_command(CMD_DELETE, first, first_length, '0, RES_DELETED);
    want(model.nodes[DeepLevel] == level + 1 && last_outcome.node_delta == -1,
         "level still active");
  endtask

  // Directed: find and the lookup command on nested routes
  task automatic test_find_lookup();
    key_t        base;
    key_t        key;
    int unsigned lengths        [$];
    next_hop_t   hops           [$];
    result_t     outcome_result;
    int unsigned length;

    start_test();
    base = model.random_key();

    // Nested routes of one key at lengths spread over the levels that own segments
    if (SmallRouteTable) begin
      for (int n = 1; n <= OwnedHigh; n += 1 + $urandom_range(2)) begin
        if (lengths.size() < 3) lengths.push_back(n);
      end
    end else begin
      for (int n = 1; n <= OwnedHigh; n += 1 + $urandom_range(KeyWidth / 6)) lengths.push_back(n);
    end
    if (lengths[lengths.size()-1] != OwnedHigh) lengths.push_back(OwnedHigh);
    $display("test %s: %0d nested routes", test_name, lengths.size());
    foreach (lengths[i]) begin
      hops.push_back(model.random_next_hop());
      run_command(CMD_INSERT, model.vary_low(base, lengths[i]), lengths[i], hops[i], $urandom_range(
                  4), outcome_result);
      want(outcome_result.code == RES_ADDED, "nested insert");
    end

    // Find each, and lengths between them
    foreach (lengths[i]) begin
      expect_command(CMD_FIND, model.vary_low(base, lengths[i]), lengths[i], '0, RES_FOUND);
      want(last_outcome.result.next_hop == hops[i] && last_outcome.result.length == lengths[i],
           "found next hop");
      if (i > 0 && lengths[i] > lengths[i-1] + 1) begin
        expect_command(CMD_FIND, base, lengths[i] - 1, '0, RES_NOT_FOUND);
      end
    end
    expect_command(CMD_FIND, base, 0, '0, RES_NOT_FOUND);

    // Lookups that part from the base key after m bits
    load        = LoadRandom;
    gap_percent = 30;
    for (int m = 0; m <= KeyWidth; m++) begin
      key = base;
      if (m < KeyWidth) begin
        key[KeyWidth-1-m] = !key[KeyWidth-1-m];
        key = model.vary_low(key, m + 1);
      end
      run_command(CMD_LOOKUP, key, $urandom_range(KeyWidth), '0, $urandom_range(6), outcome_result);
      length = 0;
      foreach (lengths[i]) if (lengths[i] <= m) length = lengths[i];
      want(
          outcome_result.code == RES_DONE && outcome_result.hit == (length != 0) &&
           outcome_result.length == length,
          $sformatf("lookup parting at %0d", m));
    end

    // Default route answers what nothing else matches
    expect_command(CMD_INSERT, model.random_key(), 0, model.random_next_hop(), RES_ADDED);
    key             = base;
    key[KeyWidth-1] = !key[KeyWidth-1];
    run_command(CMD_LOOKUP, key, 0, '0, 0, outcome_result);
    want(outcome_result.hit && outcome_result.is_default, "default answers");
    run_command(CMD_LOOKUP, base, 0, '0, 0, outcome_result);
    want(
        outcome_result.hit && !outcome_result.is_default &&
         outcome_result.length == lengths[lengths.size()-1],
        "longest route answers");
    expect_command(CMD_FIND, model.random_key(), 0, '0, RES_FOUND);
    expect_command(CMD_DELETE, model.random_key(), 0, '0, RES_DELETED);
    run_command(CMD_LOOKUP, key, 0, '0, 1, outcome_result);
    want(!outcome_result.hit, "miss after the default is deleted");
  endtask

  // Directed: default route insert, replace, find, lookup and delete
  task automatic test_default();
    next_hop_t first;
    next_hop_t second;
    result_t   outcome_result;

    start_test();
    $display("test %s: default route", test_name);
    first  = model.random_next_hop();
    second = model.random_next_hop();
    expect_command(CMD_FIND, model.random_key(), 0, '0, RES_NOT_FOUND);
    expect_command(CMD_DELETE, model.random_key(), 0, '0, RES_NOT_FOUND);
    run_command(CMD_LOOKUP, model.random_key(), 0, '0, 0, outcome_result);
    want(!outcome_result.hit, "miss without routes");

    run_command(CMD_INSERT, model.random_key(), 0, first, 0, outcome_result);
    want(
        outcome_result.code == RES_ADDED && last_outcome.write.default_we &&
         !last_outcome.write.route_we,
        "default insert");
    run_command(CMD_INSERT, model.random_key(), 0, second, 1, outcome_result);
    want(
        outcome_result.code == RES_REPLACED && outcome_result.next_hop == first &&
         !outcome_result.is_default,
        "default replace");
    run_command(CMD_FIND, model.random_key(), 0, '0, 16, outcome_result);
    want(outcome_result.code == RES_FOUND && outcome_result.next_hop == second, "default find");
    run_command(CMD_LOOKUP, model.random_key(), 0, '0, 2, outcome_result);
    want(outcome_result.hit && outcome_result.is_default && outcome_result.next_hop == second,
         "default lookup");
    run_command(CMD_DELETE, model.random_key(), 0, '0, 0, outcome_result);
    want(outcome_result.code == RES_DELETED && outcome_result.next_hop == second, "default delete");
    expect_command(CMD_FIND, model.random_key(), 0, '0, RES_NOT_FOUND);

    // Clear removes it too
    expect_command(CMD_INSERT, model.random_key(), 0, first, RES_ADDED);
    expect_command(CMD_CLEAR, '0, 0, '0, RES_DONE);
    expect_command(CMD_FIND, model.random_key(), 0, '0, RES_NOT_FOUND);
    expect_command(CMD_INSERT, model.random_key(), 0, first, RES_ADDED);
  endtask

  // Directed: direct-level bitmaps and their node counts
  task automatic test_direct();
    key_t        stems          [2];
    int unsigned low;
    result_t     outcome_result;

    start_test();
    if (DirectLevels == 0) begin
      fail("the build has no direct levels");
      return;
    end
    for (int d = 0; d < DirectLevels; d++) begin
      $display("test %s: direct level %0d", test_name, d);
      low = model.level_low(d);
      stems[0] = model.random_key();
      stems[1] = stems[0];
      if (d > 0) stems[1][KeyWidth-LevelSpan*d] = !stems[1][KeyWidth-LevelSpan*d];

      // Offsets 0 and 3 of one stem share a bitmap
      expect_command(CMD_INSERT, model.vary_low(stems[0], low), low, model.random_next_hop(),
                     RES_ADDED);
      want(last_outcome.write.direct_we && last_outcome.node_delta == 1, "first bitmap bit");
      expect_command(CMD_INSERT, model.vary_low(stems[0], low + 3), low + 3,
                     model.random_next_hop(), RES_ADDED);
      want(last_outcome.node_delta == 0 && $countones(last_outcome.write.direct_bitmap) == 2,
           "second bitmap bit");

      // A second stem, where the level has one
      if (d > 0) begin
        expect_command(CMD_INSERT, model.vary_low(stems[1], low + 1), low + 1,
                       model.random_next_hop(), RES_ADDED);
        want(model.nodes[d] == 2 && last_outcome.node_delta == 1, "second stem");
      end
      expect_command(CMD_FIND, stems[0], low + 3, '0, RES_FOUND);
      expect_command(CMD_FIND, stems[0], low + 2, '0, RES_NOT_FOUND);
      expect_command(CMD_INSERT, stems[0], low + 3, model.random_next_hop(), RES_REPLACED);

      // Deletes down to an empty bitmap
      expect_command(CMD_DELETE, stems[0], low, '0, RES_DELETED);
      want(last_outcome.node_delta == 0 && last_outcome.write.direct_bitmap != '0, "bit cleared");
      expect_command(CMD_DELETE, stems[0], low + 3, '0, RES_DELETED);
      want(last_outcome.node_delta == -1 && last_outcome.write.direct_bitmap == '0,
           "bitmap emptied");
      if (d > 0) begin
        expect_command(CMD_DELETE, stems[1], low + 1, '0, RES_DELETED);
      end
      want(model.nodes[d] == 0, "direct level empty");
      run_command(CMD_DELETE, stems[0], low, '0, 0, outcome_result);
      want(outcome_result.code == RES_NOT_FOUND, "delete in an empty level");
    end
  endtask

  // Insert a random mix of routes
  task automatic insert_some(int unsigned count);
    result_t     outcome_result;
    int unsigned length;
    for (int i = 0; i < count; i++) begin
      length = $urandom_range(KeyWidth);
      run_command(CMD_INSERT, model.random_key(), length, model.random_next_hop(), $urandom_range(3
                  ), outcome_result);
    end
  endtask

  // Directed: clear timing and what it leaves
  task automatic test_clear();
    route_ref_t previous       [$];
    result_t    outcome_result;

    start_test();
    $display("test %s: clear under full load", test_name);
    insert_some(24);
    previous = model.stored;
    run_command(CMD_CLEAR, '0, 0, '0, 255, outcome_result);
    step();
    want(outcome_result.code == RES_DONE, "clear result");
    want(busy_fall_cycle == command_cycle + ClearRows + Latency + 2 && command_bubbles == 0,
         $sformatf(
         "clear busy for %0d cycles with %0d bubbles",
         busy_fall_cycle - command_cycle,
         command_bubbles
         ));
    want(command_ready_low == ClearRows, $sformatf("ready low for %0d cycles", command_ready_low));
    foreach (previous[i]) begin
      if (i < 6) expect_command(CMD_FIND, previous[i].key, previous[i].length, '0, RES_NOT_FOUND);
    end
    if (previous.size() > 0 && previous[0].length != 0) begin
      expect_command(CMD_INSERT, previous[0].key, previous[0].length, model.random_next_hop(),
                     RES_ADDED);
      want_route_place(0, 0, "first route after the clear");
    end

    // Back to back, on an empty table, and with random gaps
    $display("test %s: clears back to back and with gaps", test_name);
    run_command(CMD_CLEAR, '0, 0, '0, 0, outcome_result);
    run_command(CMD_CLEAR, '0, 0, '0, 3, outcome_result);
    load        = LoadRandom;
    gap_percent = 50;
    insert_some(8);
    run_command(CMD_CLEAR, '0, 0, '0, 1, outcome_result);
    run_command(CMD_INSERT, model.random_key(), OwnedHigh, model.random_next_hop(), 0,
                outcome_result);
    want(outcome_result.code == RES_ADDED, "insert right after a clear");
  endtask

  // Directed: resets alone, in every phase of a command, and the first command after
  task automatic test_reset();
    result_t     outcome_result;
    int unsigned delay;
    key_t        key;
    int unsigned length;

    start_test();
    $display("test %s: reset while idle", test_name);
    insert_some(6);
    apply_reset(1);
    wait_idle();
    want(since_reset == SweepCycles - 1, $sformatf("idle from cycle %0d", since_reset));
    run_command(CMD_INSERT, model.random_key(), OwnedHigh, model.random_next_hop(), 0,
                outcome_result);
    want(
        outcome_result.code == RES_ADDED && last_outcome.write.route_bank == 0 &&
         last_outcome.write.route_way == 0,
        "first command after reset");

    // Reset in each phase of an insert, under full load and with gaps
    for (int round = 0; round < 24; round++) begin
      load        = (round % 2) ? LoadRandom : LoadFull;
      gap_percent = 40;
      insert_some(2);
      wait_idle();
      issue_command(CMD_INSERT, model.random_key(), $urandom_range(KeyWidth),
                    model.random_next_hop(), (round % 3 == 0) ? 255 : $urandom_range(8));
      delay = $urandom_range(1, (round % 3 == 0) ? 280 : 30);
      $display("test %s: reset %0d cycles into an insert", test_name, delay);
      idle(delay);
      apply_reset($urandom_range(1, 3));
      wait_idle();
      want(since_reset == SweepCycles - 1, "command in the first ready cycle");
      run_command(CMD_INSERT, model.random_key(), $urandom_range(1, OwnedHigh),
                  model.random_next_hop(), $urandom_range(2), outcome_result);
      want(outcome_result.code == RES_ADDED, "insert after reset");
    end

    // Reset in a clear and in the sweep itself
    $display("test %s: reset in a clear and in the sweep", test_name);
    issue_command(CMD_CLEAR, '0, 0, '0, 0);
    idle($urandom_range(1, ClearRows + Latency));
    apply_reset(1);
    idle($urandom_range(0, SweepCycles - 1));
    apply_reset(2);
    wait_idle();
    insert_stem(DeepLevel, -1, -1, RES_ADDED, key, length);
    want_node_place(0, 0, 1, "first node after reset");
  endtask

  // Run one command and measure its time and bubbles at the ports
  task automatic timed_command(cmd_op_e op_code, key_t key, int unsigned length,
                               int unsigned wait_value, int unsigned expected_time,
                               int unsigned expected_bubbles);
    int unsigned expected_ready_low;
    result_t outcome_result;
    expected_ready_low = (op_code == CMD_CLEAR) ? ClearRows : expected_bubbles;
    run_command(op_code, key, length, model.random_next_hop(), wait_value, outcome_result);
    step();
    $display("test %s: op %0d code %0d wait %0d took %0d cycles with %0d bubbles", test_name,
             op_code, outcome_result.code, wait_value, busy_fall_cycle - command_cycle,
             command_bubbles);
    if (!busy_fallen || busy_fall_cycle - command_cycle != expected_time ||
        command_bubbles != expected_bubbles || command_ready_low != expected_ready_low) begin
      fail($sformatf(
           "command %0d wait %0d: busy %0d, bubbles %0d, ready low %0d, expected %0d, %0d, %0d",
           op_code,
           wait_value,
           busy_fall_cycle - command_cycle,
           command_bubbles,
           command_ready_low,
           expected_time,
           expected_bubbles,
           expected_ready_low
           ));
    end
  endtask

  // Directed: command time under full load
  task automatic test_timing_full();
    int unsigned waits         [4];
    int unsigned wait_value;
    int unsigned with_write;
    int unsigned without_write;
    key_t        key;
    int unsigned length;

    start_test();
    waits = '{0, 1, 16, 255};
    foreach (waits[i]) begin
      wait_value    = waits[i];
      with_write    = 2 * wait_value + 2 * Latency + 5;
      without_write = wait_value + Latency + 3;
      key           = model.random_key();
      length        = $urandom_range(1, OwnedHigh);
      timed_command(CMD_INSERT, key, length, wait_value, with_write, 2);
      timed_command(CMD_INSERT, key, length, wait_value, with_write, 2);
      timed_command(CMD_FIND, key, length, wait_value, without_write, 1);
      timed_command(CMD_LOOKUP, key, 0, wait_value, without_write, 1);
      timed_command(CMD_DELETE, key, length, wait_value, with_write, 2);
      timed_command(CMD_DELETE, key, length, wait_value, without_write, 1);
      timed_command(CMD_FIND, key, length, wait_value, without_write, 1);
      timed_command(CMD_INSERT, key, 0, wait_value, with_write, 2);
      timed_command(CMD_DELETE, key, 0, wait_value, with_write, 2);
      timed_command(CMD_CLEAR, key, 0, wait_value, ClearRows + Latency + 2, 0);
    end
    want(free_entries == 0, $sformatf(
         "%0d ops entered without a bubble under full load", free_entries));
  endtask

  // Directed and random: ops that find a free cycle take no bubble
  task automatic test_timing_gaps();
    result_t         outcome_result;
    longint unsigned start;
    int unsigned     wait_value;
    int unsigned     probe_at;
    int unsigned     write_at;
    key_t            key;
    int unsigned     length;

    start_test();

    // Scripted free cycles for the probe and the write
    $display("test %s: scripted free cycles", test_name);
    load = LoadScript;
    for (int round = 0; round < 12; round++) begin
      wait_value = (round < 4) ? round : $urandom_range(2, 20);
      probe_at   = $urandom_range(wait_value);
      write_at   = $urandom_range(wait_value);
      wait_idle();
      start = cycle;
      free_cycle.delete();
      free_cycle[start+1+probe_at] = 1'b1;
      free_cycle[start+1+probe_at+Latency+1+write_at] = 1'b1;
      if (round % 2 == 0) begin
        key    = model.random_key();
        length = $urandom_range(OwnedHigh);
        run_command(CMD_INSERT, key, length, model.random_next_hop(), wait_value, outcome_result);
      end else begin
        run_command(CMD_DELETE, key, length, '0, wait_value, outcome_result);
      end
      step();
      want(command_cycle == start, "command in the scripted cycle");
      if (busy_fall_cycle - start != probe_at + write_at + 2 * Latency + 3 ||
          command_bubbles != 0) begin
        fail($sformatf(
             "wait %0d with free cycles at +%0d and +%0d: busy for %0d cycles, %0d bubbles",
             wait_value,
             probe_at,
             write_at,
             busy_fall_cycle - start,
             command_bubbles
             ));
      end
    end
    free_cycle.delete();

    // Random gaps of several densities
    load = LoadRandom;
    foreach (code_count[i]) code_count[i] = 0;
    free_entries   = 0;
    bubble_entries = 0;
    for (int round = 0; round < 200; round++) begin
      gap_percent = (round % 4 == 0) ? 5 : (round % 4 == 1) ? 30 : (round % 4 == 2) ? 70 : 95;
      run_command((round % 3 == 0) ? CMD_FIND : CMD_INSERT, model.random_key(), $urandom_range(
                  KeyWidth), model.random_next_hop(), $urandom_range(12), outcome_result);
    end
    $display("test %s: %0d ops entered in free cycles, %0d in bubbles", test_name, free_entries,
             bubble_entries);
    want(free_entries > 0 && bubble_entries > 0, "free and bubble entries");
  endtask





  task automatic test_random();
    int unsigned commands;
    int unsigned choice;
    int unsigned length;
    key_t        key;
    route_ref_t  route;
    cmd_op_e     op_code;
    result_t     outcome_result;
    int          other;
    int unsigned epoch;
    int unsigned mix            [4];

    if (!$value$plusargs("commands=%d", commands)) commands = DefaultCommands;
    start_test();
    foreach (model.base_keys[i]) model.base_keys[i] = model.random_key();
    model.empty_node_pair(DeepLevel, model.hot_node[0], model.hot_node[1], model.hot_other);
    model.empty_route_pair(model.hot_route[0], model.hot_route[1], other);
    foreach (code_count[i]) code_count[i] = 0;
    $display("test %s: %0d random commands", test_name, commands);

    for (int n = 0; n < commands; n++) begin
      // Load of the port for this command
      choice = $urandom_range(9);
      load = (choice < 5) ? LoadFull : LoadRandom;
      gap_percent = $urandom_range(5, 95);

      // Mix of the epoch: grow, churn, grow, shrink
      epoch = (n / 250) % 4;
      mix = (epoch == 1) ? '{40, 25, 17, 17} : (epoch == 3) ? '{15, 50, 15, 19} : '{65, 8, 12, 14};

      // Command and operands
      choice = $urandom_range(999);
      length = 0;
      key = model.random_key();
      if (choice == 999) begin
        op_code = CMD_CLEAR;
      end else if (choice < 10 * mix[0]) begin
        op_code = CMD_INSERT;
        choice  = $urandom_range(99);
        if (choice < 25 && model.stored.size() > 0) begin
          route  = model.stored[$urandom_range(model.stored.size() - 1)];
          key    = model.vary_low(route.key, route.length);
          length = route.length;
        end else if (choice < 55) begin
          if (!model.hot_route_key(key, length)) model.random_route(key, length);
        end else begin
          model.random_route(key, length);
        end
      end else if (choice < 10 * (mix[0] + mix[1])) begin
        op_code = CMD_DELETE;
        if ($urandom_range(9) < 8 && model.stored.size() > 0) begin
          route  = model.stored[$urandom_range(model.stored.size() - 1)];
          key    = model.vary_low(route.key, route.length);
          length = route.length;
        end else begin
          model.random_route(key, length);
        end
      end else if (choice < 10 * (mix[0] + mix[1] + mix[2])) begin
        op_code = CMD_FIND;
        if ($urandom_range(9) < 6 && model.stored.size() > 0) begin
          route  = model.stored[$urandom_range(model.stored.size() - 1)];
          key    = model.vary_low(route.key, route.length);
          length = route.length;
        end else begin
          model.random_route(key, length);
        end
      end else begin
        op_code = CMD_LOOKUP;
        if (model.stored.size() > 0) begin
          route = model.stored[$urandom_range(model.stored.size()-1)];
          key   = route.key ^ (model.random_key() >> $urandom_range(KeyWidth));
        end
        length = $urandom_range(KeyWidth);
      end

      run_command(op_code, key, length, model.random_next_hop(), model.random_wait(),
                  outcome_result);

      // Gap before the next command, sometimes none
      if ($urandom_range(1)) idle($urandom_range(6));
      if ($urandom_range(99) == 0) model.random_range();
      if ((n + 1) % 500 == 0) begin
        $display("test %s: %0d commands, %0d routes stored, %0d errors", test_name, n + 1,
                 model.routes, errors);
      end
    end
    wait_idle();

    // Final sweep: every stored route is found
    foreach (model.stored[i]) begin
      if (i < 200) begin
        run_command(CMD_FIND, model.stored[i].key, model.stored[i].length, '0, 0, outcome_result);
        want(outcome_result.code == RES_FOUND, "stored route found at the end");
      end
    end
    $display("test %s: added %0d replaced %0d deleted %0d not found %0d found %0d done %0d",
             test_name, code_count[RES_ADDED], code_count[RES_REPLACED], code_count[RES_DELETED],
             code_count[RES_NOT_FOUND], code_count[RES_FOUND], code_count[RES_DONE]);
    $display("test %s: full %0d (route %0d, node %0d, range %0d), nodes freed %0d", test_name,
             code_count[RES_FULL], full_route_count, full_node_count, full_range_count,
             model.freed_nodes);
    $display("test %s: %0d ops in free cycles, %0d in bubbles", test_name, free_entries,
             bubble_entries);
    for (int c = RES_ADDED; c <= RES_DONE; c++)
      want(code_count[c] > 0, $sformatf("code %0d seen", c));
    want(full_route_count > 0 && full_node_count > 0, "route and node refusals seen");
  endtask

  // Check the hash model against the specification's vectors
  task automatic check_vectors();
    key_t key;
    if (KeyWidth == 64) begin
      key = key_t'(64'h20010DB885A30000);
      want(model.node_crc(key, 4) == 32'h75229E22 && model.node_crc(key, 9
           ) == 32'hC7FE6D4F && model.node_crc(key, 15) == 32'h0813903A && model.route_crc(key, 1
           ) == 32'h498EEBA0 && model.route_crc(key, 48) == 32'h0F5DB123,
           "large vectors of 20010DB885A30000");
      key = key_t'(64'h0123456789ABCDEF);
      want(model.node_crc(key, 15) == 32'h75F8D21C && model.route_crc(key, 64) == 32'h208E831F,
           "large vectors of 0123456789ABCDEF");
      key = key_t'(64'hFFFFFFFFFFFFFFFF);
      want(model.node_crc(key, 9) == 32'hB39ABDF1 && model.route_crc(key, 24) == 32'h3B87106A,
           "large vectors of FFFFFFFFFFFFFFFF");
    end else if (KeyWidth == 32) begin
      want(model.node_crc(key_t'(32'hC0A80100), 4) == 32'hDDDEE892 && model.route_crc(
           key_t'(32'hC0A80100), 24) == 32'h5456CD42 && model.node_crc(key_t'(32'h0A000001), 7
           ) == 32'hA2A98A34 && model.route_crc(key_t'(32'h0A000001), 32) == 32'hE78F6411,
           "small vectors");
    end else if (KeyWidth == 12) begin
      want(model.node_crc(key_t'(12'hABC), 2) == 32'h2EFEAEA4 && model.route_crc(key_t'(12'hABC), 5
           ) == 32'h64E33373, "formal vectors");
    end else begin
      fail("no hash vectors for this key width");
    end
  endtask

  initial begin
    model            = new();
    rst_n            = 1'b1;
    reset_hold       = 1'b1;
    test_en          = $test$plusargs("test_en");
    cycle            = 0;
    since_reset      = 0;
    load             = LoadFull;
    gap_percent      = 0;
    command_count    = 0;
    free_entries     = 0;
    bubble_entries   = 0;
    busy_fallen      = 1'b1;
    busy_fall_cycle  = 0;
    command_cycle    = 0;
    first_failure    = "";
    accept           = 1'b0;
    cmd              = '0;
    full_route_count = 0;
    full_node_count  = 0;
    full_range_count = 0;
    foreach (code_count[i]) code_count[i] = 0;
    reset_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "engine_insert";
    $display("test %s: key width %0d, %0d levels, %0d direct, %0d segments, %0d clear rows",
             test_name, KeyWidth, Levels, DirectLevels, Segments, ClearRows);
    check_vectors();

    // Assert the reset after time 0, so that every flop sees its falling edge
    #0.5 rst_n = 1'b0;

    case (test_name)
      "engine_insert":      test_insert();
      "engine_lowest_way":  test_lowest_way();
      "engine_node_full":   test_node_full();
      "engine_range_empty": test_range_empty();
      "engine_route_full":  test_route_full();
      "engine_replace":     test_replace();
      "engine_delete":      test_delete();
      "engine_find_lookup": test_find_lookup();
      "engine_default":     test_default();
      "engine_direct":      test_direct();
      "engine_clear":       test_clear();
      "engine_reset":       test_reset();
      "engine_timing_full": test_timing_full();
      "engine_timing_gaps": test_timing_gaps();
      "engine_random":      test_random();
      default:              fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    idle(Latency + 2);
    report_problems();
    $display("test %s: %0d commands, %0d errors", test_name, command_count, errors);
    finish_test(errors == 0, first_failure);
  end

endmodule

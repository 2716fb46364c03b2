// LPM lookup reference model

package tcms_lpm_ref_pkg;

  import tcms_lpm_cfg_pkg::*;

  // Build figures
  localparam int unsigned RefLatency = 8;
  localparam int unsigned RefNodeColumns = (KeyWidth > 32) ? 12 : (KeyWidth > 12) ? 8 : 2;
  localparam int unsigned RefRouteColumns = (KeyWidth > 32) ? 12 : (KeyWidth > 12) ? 8 : 2;
  localparam int unsigned RefLengths = KeyWidth + 1;
  localparam int unsigned RefKeyBytes = (KeyWidth + 7) / 8;
  localparam int unsigned RefBanks = 2;
  localparam int unsigned RefNodeBucketBits = $clog2(SegmentBuckets);
  localparam int unsigned RefRouteBucketBits = $clog2(RouteBuckets);
  localparam int unsigned RefRangeFieldMask = 32'h1F;
  localparam int unsigned RefHopMask = (NextHopWidth >= 32) ? 32'hFFFF_FFFF :
      (32'd1 << NextHopWidth) - 1;
  localparam int unsigned RefFilterBits = 14;
  localparam bit [31:0] RefNodePoly = 32'hEDB88320;
  localparam bit [31:0] RefRoutePoly = 32'h82F63B78;

  typedef bit [63:0] ref_key_t;

  localparam ref_key_t RefKeyMask = (KeyWidth >= 64) ? '1 : (64'd1 << KeyWidth) - 1;

  typedef enum int unsigned {
    REF_NONE      = 0,
    REF_ADDED     = 1,
    REF_REPLACED  = 2,
    REF_FULL      = 3,
    REF_DELETED   = 4,
    REF_NOT_FOUND = 5,
    REF_FOUND     = 6,
    REF_DONE      = 7
  } ref_code_e;

  typedef struct {
    bit          hit;
    bit          is_default;
    int unsigned length;
    int unsigned next_hop;
  } ref_answer_t;

  typedef struct {
    ref_code_e   code;
    bit          hit;
    bit          is_default;
    int unsigned length;
    int unsigned next_hop;
  } ref_result_t;

  // Key cut to its top bits
  function automatic ref_key_t ref_mask(ref_key_t key, int unsigned length);
    if (length == 0) begin
      return '0;
    end
    if (length >= KeyWidth) begin
      return key & RefKeyMask;
    end
    return key & RefKeyMask & ~((ref_key_t'(1) << (KeyWidth - length)) - 1);
  endfunction

  // Reflected CRC over a byte string
  function automatic bit [31:0] ref_crc_bytes(bit [31:0] poly, byte unsigned data[]);
    bit [31:0] crc;
    crc = '1;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      for (int unsigned shift = 0; shift < 8; shift++) begin
        crc = (crc >> 1) ^ (crc[0] ? poly : 32'h0);
      end
    end
    return ~crc;
  endfunction

  // Hash message: masked key, least significant byte first, then the last byte
  function automatic bit [31:0] ref_crc_message(bit [31:0] poly, ref_key_t masked,
                                                int unsigned last);
    byte unsigned data[];
    data = new[RefKeyBytes + 1];
    for (int unsigned i = 0; i < RefKeyBytes; i++) begin
      data[i] = masked[8*i+:8];
    end
    data[RefKeyBytes] = last[7:0];
    return ref_crc_bytes(poly, data);
  endfunction

  function automatic bit [31:0] ref_node_crc(ref_key_t key, int unsigned level);
    return ref_crc_message(RefNodePoly, ref_mask(key, 4 * level), level);
  endfunction

  function automatic bit [31:0] ref_route_crc(ref_key_t key, int unsigned length);
    return ref_crc_message(RefRoutePoly, ref_mask(key, length), length);
  endfunction

  // Bucket and segment bits of a hash value
  function automatic int unsigned ref_node_bucket(bit [31:0] crc, int unsigned bank);
    return int'((crc >> (bank * RefNodeBucketBits)) & (SegmentBuckets - 1));
  endfunction

  function automatic int unsigned ref_node_select(bit [31:0] crc);
    return int'((crc >> (RefBanks * RefNodeBucketBits)) & (Segments - 1));
  endfunction

  function automatic int unsigned ref_route_bucket(bit [31:0] crc, int unsigned bank);
    return int'((crc >> (bank * RefRouteBucketBits)) & (RouteBuckets - 1));
  endfunction

  function automatic int unsigned ref_level_of(int unsigned length);
    return (length - 1) / 4;
  endfunction

  function automatic ref_answer_t ref_no_answer();
    ref_answer_t answer;
    answer = '{hit: 1'b0, is_default: 1'b0, length: 0, next_hop: 0};
    return answer;
  endfunction

  function automatic ref_result_t ref_no_result(ref_code_e code);
    ref_result_t result;
    result = '{code: code, hit: 1'b0, is_default: 1'b0, length: 0, next_hop: 0};
    return result;
  endfunction

  function automatic ref_result_t ref_hit_result(ref_code_e code, int unsigned length,
                                                 int unsigned next_hop);
    ref_result_t result;
    result = '{code: code, hit: 1'b1, is_default: 1'b0, length: length, next_hop: next_hop};
    return result;
  endfunction

  // Route set, placement counts and ranges, one command at a time
  class tcms_lpm_ref;

    // Routes of length 1 and more, by length and masked prefix
    int unsigned      route_hop      [RefLengths] [       ref_key_t];
    int unsigned      route_bank     [RefLengths] [       ref_key_t];
    int unsigned      length_routes  [RefLengths];
    shortint unsigned length_filter  [RefLengths] [2**RefFilterBits];
    int unsigned      used_lengths   [         $];
    ref_key_t         length_mask    [RefLengths];
    int unsigned      route_entries;
    bit               default_valid;
    int unsigned      default_hop;

    // Nodes, by level and stem: routes under the stem, and the entry's place
    int unsigned      node_routes    [    Levels] [       ref_key_t];
    int unsigned      node_segment   [    Levels] [       ref_key_t];
    int unsigned      node_bank      [    Levels] [       ref_key_t];
    int unsigned      level_nodes    [    Levels];

    // Valid entries of every candidate bucket
    int unsigned      segment_fill   [  Segments] [        RefBanks] [SegmentBuckets];
    int unsigned      segment_entries[  Segments];
    int unsigned      route_fill     [  RefBanks] [    RouteBuckets];

    // Level ranges
    int unsigned      level_first    [    Levels];
    int unsigned      level_count    [    Levels];

    // Last change, for the answer before it
    bit               change_valid;
    int unsigned      change_length;
    ref_key_t         change_prefix;
    bit               change_present;
    int unsigned      change_hop;

    // Flat list of stored routes, rebuilt when read after a change
    bit               flat_stale;
    ref_key_t         flat_key       [         $];
    int unsigned      flat_length    [         $];
    int unsigned      flat_hop       [         $];

    function new();
      for (int unsigned n = 0; n < RefLengths; n++) begin
        length_mask[n]   = ref_mask('1, n);
        length_routes[n] = 0;
        length_filter[n] = '{default: 0};
      end
      reset();
    endfunction

    // Empty tables and reset ranges
    function void reset();
      for (int unsigned j = 0; j < Levels; j++) begin
        int unsigned k;
        k = j - DirectLevels;
        level_first[j] = 0;
        level_count[j] = 0;
        if (j >= DirectLevels && k < Segments) begin
          level_first[j] = k;
          level_count[j] = 1;
        end
      end
      clear();
    endfunction

    // Empty tables, ranges kept
    function void clear();
      for (int unsigned n = 0; n < RefLengths; n++) begin
        route_hop[n].delete();
        route_bank[n].delete();
        if (length_routes[n] != 0) begin
          length_filter[n] = '{default: 0};
        end
        length_routes[n] = 0;
      end
      used_lengths.delete();
      route_entries = 0;
      default_valid = 1'b0;
      default_hop   = 0;
      for (int unsigned j = 0; j < Levels; j++) begin
        node_routes[j].delete();
        node_segment[j].delete();
        node_bank[j].delete();
        level_nodes[j] = 0;
      end
      for (int unsigned s = 0; s < Segments; s++) begin
        segment_entries[s] = 0;
        for (int unsigned bank = 0; bank < RefBanks; bank++) begin
          for (int unsigned b = 0; b < SegmentBuckets; b++) begin
            segment_fill[s][bank][b] = 0;
          end
        end
      end
      for (int unsigned bank = 0; bank < RefBanks; bank++) begin
        for (int unsigned b = 0; b < RouteBuckets; b++) begin
          route_fill[bank][b] = 0;
        end
      end
      change_valid = 1'b0;
      flat_stale   = 1'b1;
    endfunction

    // Filter slot of a prefix. A lookup skips a length whose slot is empty,
    // which saves most map searches of lengths that do not match.
    protected function int unsigned filter_slot(ref_key_t prefix, int unsigned length);
      ref_key_t value;
      value = (prefix >> (KeyWidth - length)) * 64'h9E37_79B9_7F4A_7C15;
      return int'(value >> (64 - RefFilterBits));
    endfunction

    // Keep the list of lengths with routes, longest first
    protected function void refresh_lengths();
      used_lengths.delete();
      for (int n = KeyWidth; n >= 1; n--) begin
        if (length_routes[n] != 0) begin
          used_lengths.push_back(n);
        end
      end
    endfunction

    protected function void note_change(int unsigned length, ref_key_t prefix, bit present,
                                        int unsigned hop);
      change_valid   = 1'b1;
      change_length  = length;
      change_prefix  = prefix;
      change_present = present;
      change_hop     = hop;
      flat_stale     = 1'b1;
    endfunction

    // Segment of a stem under the level's current range
    function int unsigned node_segment_of(int unsigned level, bit [31:0] crc);
      if (level_count[level] == 0) begin
        return level_first[level];
      end
      return level_first[level] + (ref_node_select(crc) & (level_count[level] - 1));
    endfunction

    // Search the longest matching route
    function ref_answer_t lookup(ref_key_t key);
      ref_answer_t answer;
      answer = ref_no_answer();
      foreach (used_lengths[i]) begin
        int unsigned n;
        ref_key_t prefix;
        n = used_lengths[i];
        prefix = key & length_mask[n];
        if (length_filter[n][filter_slot(prefix, n)] != 0 && route_hop[n].exists(prefix)) begin
          answer.hit      = 1'b1;
          answer.length   = n;
          answer.next_hop = route_hop[n][prefix];
          return answer;
        end
      end
      if (default_valid) begin
        answer.hit        = 1'b1;
        answer.is_default = 1'b1;
        answer.next_hop   = default_hop;
      end
      return answer;
    endfunction

    // Search with the last changed route in its old state
    function ref_answer_t lookup_before(ref_key_t key);
      ref_answer_t answer;
      if (!change_valid) begin
        return lookup(key);
      end
      answer = ref_no_answer();
      for (int n = KeyWidth; n >= 0; n--) begin
        ref_key_t prefix;
        bit present;
        int unsigned hop;
        prefix = key & length_mask[n];
        if (n == change_length && prefix == change_prefix) begin
          present = change_present;
          hop     = change_hop;
        end else if (n == 0) begin
          present = default_valid;
          hop     = default_hop;
        end else if (length_routes[n] != 0 && route_hop[n].exists(prefix)) begin
          present = 1'b1;
          hop     = route_hop[n][prefix];
        end else begin
          present = 1'b0;
          hop     = 0;
        end
        if (present) begin
          answer.hit        = 1'b1;
          answer.is_default = (n == 0);
          answer.length     = n;
          answer.next_hop   = hop;
          return answer;
        end
      end
      return answer;
    endfunction

    function ref_result_t lookup_command(ref_key_t key);
      ref_answer_t answer;
      ref_result_t result;
      answer = lookup(key);
      result = '{
          code: REF_DONE,
          hit: answer.hit,
          is_default: answer.is_default,
          length: answer.length,
          next_hop: answer.next_hop
      };
      return result;
    endfunction

    function ref_result_t insert(ref_key_t key, int unsigned length, int unsigned next_hop);
      ref_key_t           prefix;
      ref_key_t           stem;
      int unsigned        hop;
      int unsigned        level;
      bit          [31:0] route_crc;
      bit          [31:0] node_crc;
      int unsigned        route_bucket[RefBanks];
      int unsigned        node_bucket [RefBanks];
      int unsigned        segment;
      int unsigned        bank;
      bit                 new_node;
      ref_result_t        result;

      // Refused by the registers
      if (length > KeyWidth) begin
        return ref_no_result(REF_NONE);
      end
      hop = next_hop & RefHopMask;
      prefix = ref_mask(key, length);

      // Default route
      if (length == 0) begin
        if (default_valid) begin
          result = ref_hit_result(REF_REPLACED, 0, default_hop);
          note_change(0, '0, 1'b1, default_hop);
        end else begin
          result = ref_no_result(REF_ADDED);
          note_change(0, '0, 1'b0, 0);
        end
        default_valid = 1'b1;
        default_hop   = hop;
        return result;
      end

      // Stored route
      if (route_hop[length].exists(prefix)) begin
        result = ref_hit_result(REF_REPLACED, length, route_hop[length][prefix]);
        note_change(length, prefix, 1'b1, route_hop[length][prefix]);
        route_hop[length][prefix] = hop;
        return result;
      end

      // Check the route entry's room
      route_crc = ref_route_crc(prefix, length);
      for (int unsigned b = 0; b < RefBanks; b++) begin
        route_bucket[b] = ref_route_bucket(route_crc, b);
      end
      if (route_fill[0][route_bucket[0]] >= RouteWays &&
          route_fill[1][route_bucket[1]] >= RouteWays) begin
        return ref_no_result(REF_FULL);
      end

      // Check the node entry's room
      level = ref_level_of(length);
      stem = ref_mask(prefix, 4 * level);
      new_node = !node_routes[level].exists(stem);
      segment = 0;
      if (new_node && level >= DirectLevels) begin
        if (level_count[level] == 0) begin
          return ref_no_result(REF_FULL);
        end
        node_crc = ref_node_crc(stem, level);
        segment  = node_segment_of(level, node_crc);
        for (int unsigned b = 0; b < RefBanks; b++) begin
          node_bucket[b] = ref_node_bucket(node_crc, b);
        end
        if (segment_fill[segment][0][node_bucket[0]] >= SegmentWays &&
            segment_fill[segment][1][node_bucket[1]] >= SegmentWays) begin
          return ref_no_result(REF_FULL);
        end
      end

      // Place the route entry
      bank = (route_fill[1][route_bucket[1]] < route_fill[0][route_bucket[0]]) ? 1 : 0;
      route_fill[bank][route_bucket[bank]]++;
      route_hop[length][prefix]  = hop;
      route_bank[length][prefix] = bank;
      route_entries++;
      length_routes[length]++;
      length_filter[length][filter_slot(prefix, length)]++;
      if (length_routes[length] == 1) begin
        refresh_lengths();
      end

      // Place or extend the node
      if (new_node) begin
        node_routes[level][stem] = 1;
        level_nodes[level]++;
        if (level >= DirectLevels) begin
          bank = (segment_fill[segment][1][node_bucket[1]] <
                  segment_fill[segment][0][node_bucket[0]]) ? 1 : 0;
          segment_fill[segment][bank][node_bucket[bank]]++;
          segment_entries[segment]++;
          node_segment[level][stem] = segment;
          node_bank[level][stem]    = bank;
        end
      end else begin
        node_routes[level][stem]++;
      end

      note_change(length, prefix, 1'b0, 0);
      return ref_no_result(REF_ADDED);
    endfunction

    // DELETE
    function ref_result_t remove(ref_key_t key, int unsigned length);
      ref_key_t    prefix;
      ref_key_t    stem;
      int unsigned level;
      int unsigned hop;
      int unsigned bank;
      int unsigned segment;
      bit [31:0]   crc;
      ref_result_t result;

      if (length > KeyWidth) begin
        return ref_no_result(REF_NONE);
      end
      prefix = ref_mask(key, length);

      // Default route
      if (length == 0) begin
        if (!default_valid) begin
          return ref_no_result(REF_NOT_FOUND);
        end
        result = ref_hit_result(REF_DELETED, 0, default_hop);
        note_change(0, '0, 1'b1, default_hop);
        default_valid = 1'b0;
        default_hop   = 0;
        return result;
      end

      if (!route_hop[length].exists(prefix)) begin
        return ref_no_result(REF_NOT_FOUND);
      end
      hop = route_hop[length][prefix];
      result = ref_hit_result(REF_DELETED, length, hop);
      note_change(length, prefix, 1'b1, hop);

      // Free the route entry
      crc  = ref_route_crc(prefix, length);
      bank = route_bank[length][prefix];
      route_fill[bank][ref_route_bucket(crc, bank)]--;
      route_hop[length].delete(prefix);
      route_bank[length].delete(prefix);
      route_entries--;
      length_routes[length]--;
      length_filter[length][filter_slot(prefix, length)]--;
      if (length_routes[length] == 0) begin
        refresh_lengths();
      end

      // Free the node when its last route goes
      level = ref_level_of(length);
      stem  = ref_mask(prefix, 4 * level);
      node_routes[level][stem]--;
      if (node_routes[level][stem] == 0) begin
        node_routes[level].delete(stem);
        level_nodes[level]--;
        if (level >= DirectLevels) begin
          crc     = ref_node_crc(stem, level);
          segment = node_segment[level][stem];
          bank    = node_bank[level][stem];
          segment_fill[segment][bank][ref_node_bucket(crc, bank)]--;
          segment_entries[segment]--;
          node_segment[level].delete(stem);
          node_bank[level].delete(stem);
        end
      end
      return result;
    endfunction

    function ref_result_t find(ref_key_t key, int unsigned length);
      ref_key_t prefix;
      if (length > KeyWidth) begin
        return ref_no_result(REF_NONE);
      end
      prefix = ref_mask(key, length);
      if (length == 0) begin
        if (!default_valid) begin
          return ref_no_result(REF_NOT_FOUND);
        end
        return ref_hit_result(REF_FOUND, 0, default_hop);
      end
      if (!route_hop[length].exists(prefix)) begin
        return ref_no_result(REF_NOT_FOUND);
      end
      return ref_hit_result(REF_FOUND, length, route_hop[length][prefix]);
    endfunction

    function bit changes(ref_result_t result);
      return result.code inside {REF_ADDED, REF_REPLACED, REF_DELETED};
    endfunction

    // Range write: arguments are the register fields
    function bit range_write(int unsigned level, int unsigned first, int unsigned count);
      first &= RefRangeFieldMask;
      count &= RefRangeFieldMask;
      if (level < DirectLevels || level >= Levels) begin
        return 1'b0;
      end
      if (level_nodes[level] != 0) begin
        return 1'b0;
      end
      if (count != 0 && (count & (count - 1)) != 0) begin
        return 1'b0;
      end
      if (first + count > Segments) begin
        return 1'b0;
      end
      for (int unsigned j = DirectLevels; j < Levels; j++) begin
        if (j != level && count != 0 && level_count[j] != 0 &&
            first < level_first[j] + level_count[j] && level_first[j] < first + count) begin
          return 1'b0;
        end
      end
      level_first[level] = first;
      level_count[level] = count;
      return 1'b1;
    endfunction

    function int unsigned range_first(int unsigned level);
      return (level < Levels) ? level_first[level] : 0;
    endfunction

    function int unsigned range_count(int unsigned level);
      return (level < Levels) ? level_count[level] : 0;
    endfunction

    function int unsigned nodes(int unsigned level);
      return (level < Levels) ? level_nodes[level] : 0;
    endfunction

    function int unsigned segment_nodes(int unsigned segment);
      return (segment < Segments) ? segment_entries[segment] : 0;
    endfunction

    function int unsigned routes();
      return route_entries;
    endfunction

    function bit default_set();
      return default_valid;
    endfunction

    // Wrapper reads of the node levels that hold nodes
    protected function int unsigned level_reads(int unsigned level);
      if (level_nodes[level] == 0) begin
        return 0;
      end
      return (level < DirectLevels) ? 1 : RefBanks * RefNodeColumns;
    endfunction

    function int unsigned lookup_reads(ref_key_t key);
      int unsigned reads;
      ref_answer_t answer;
      reads = 0;
      for (int unsigned j = 0; j < Levels; j++) begin
        reads += level_reads(j);
      end
      answer = lookup(key);
      if (answer.hit && !answer.is_default) begin
        reads += RefBanks * RefRouteColumns;
      end
      return reads;
    endfunction

    function int unsigned probe_reads(ref_key_t key, int unsigned length);
      if (length == 0 || length > KeyWidth) begin
        return 0;
      end
      return level_reads(ref_level_of(length)) + RefBanks * RefRouteColumns;
    endfunction

    function int unsigned stored_count();
      return route_entries + int'(default_valid);
    endfunction

    protected function void refresh_flat();
      flat_key.delete();
      flat_length.delete();
      flat_hop.delete();
      if (default_valid) begin
        flat_key.push_back('0);
        flat_length.push_back(0);
        flat_hop.push_back(default_hop);
      end
      for (int unsigned n = 1; n < RefLengths; n++) begin
        ref_key_t prefix;
        if (route_hop[n].first(prefix) != 0) begin
          do begin
            flat_key.push_back(prefix);
            flat_length.push_back(n);
            flat_hop.push_back(route_hop[n][prefix]);
          end while (route_hop[n].next(
              prefix
          ) != 0);
        end
      end
      flat_stale = 1'b0;
    endfunction

    // Stored routes by index: the default route first, then by length and prefix
    function void stored_at(int unsigned index, output ref_key_t key, output int unsigned length,
                            output int unsigned next_hop);
      if (flat_stale) begin
        refresh_flat();
      end
      if (index >= flat_key.size()) begin
        $error("stored_at: index %0d past the %0d stored routes", index, flat_key.size());
        key      = '0;
        length   = 0;
        next_hop = 0;
        return;
      end
      key      = flat_key[index];
      length   = flat_length[index];
      next_hop = flat_hop[index];
    endfunction

    // Placement counts, for tests of the model itself
    function int unsigned route_bucket_fill(int unsigned bank, int unsigned bucket);
      return route_fill[bank][bucket];
    endfunction

    function int unsigned segment_bucket_fill(int unsigned segment, int unsigned bank,
                                              int unsigned bucket);
      return segment_fill[segment][bank][bucket];
    endfunction

  endclass

endpackage

// LPM hash testbench

module tb_tcms_lpm_hash;
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_ref_pkg::*;

  localparam int unsigned HashLatency = 1;
  localparam int unsigned MatchLatency = 1;
  localparam int unsigned MaxCycles = 2000000;
  localparam int unsigned ProgressCycles = 10000;
  localparam int unsigned MaxReports = 20;
  localparam int unsigned NodeBucketBits = $clog2(SegmentBuckets);
  localparam int unsigned RouteBucketBits = $clog2(RouteBuckets);

  `include "tb_tcms_common.svh"

  import "DPI-C" function int unsigned lpm_node_crc_zlib(
    input int unsigned key_lo,
    input int unsigned key_hi,
    input int unsigned key_width,
    input int unsigned level
  );

  import "DPI-C" function int unsigned lpm_route_crc_c(
    input int unsigned key_lo,
    input int unsigned key_hi,
    input int unsigned key_width,
    input int unsigned length
  );

  import "DPI-C" function int unsigned lpm_text_crc32_zlib(input string text);

  import "DPI-C" function int unsigned lpm_text_crc32c_c(input string text);

  // One vector of a file
  typedef struct {
    bit          node;
    ref_key_t    key;
    int unsigned amount;
    bit [31:0]   crc;
    int unsigned bucket0;
    int unsigned bucket1;
    int unsigned select;
    string       where;
  } vector_t;

  // One op in flight, with the ranges it met
  typedef struct {
    bit          valid;
    ref_key_t    key;
    int unsigned first[Levels];
    int unsigned count[Levels];
    int          vector;
  } expect_t;

  // One op of the match unit in flight, with the route tag it should give
  typedef struct {
    bit                     valid;
    tcms_lpm_pkg::op_kind_e kind;
    ref_key_t               key;
    int unsigned            length;
    int                     vector;
    string                  stimulus;
  } route_expect_t;

  tcms_lpm_pkg::op_t                       op;
  tcms_lpm_pkg::level_range_t [Levels-1:0] ranges;
  tcms_lpm_pkg::level_hash_t  [Levels-1:0] hashes;

  tcms_lpm_hash u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .test_en_i(1'b0),
      .op_i     (op),
      .ranges_i (ranges),
      .hash_o   (hashes)
  );

  tcms_lpm_pkg::op_t                            match_op;
  tcms_lpm_pkg::level_match_t    [  Levels-1:0] direct;
  tcms_lpm_pkg::segment_result_t [Segments-1:0] segment_results;
  tcms_lpm_pkg::default_route_t                 default_route;
  tcms_lpm_pkg::route_req_t                     route_req;

  tcms_lpm_match u_match (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .test_en_i (1'b0),
      .op_p_i    (match_op),
      .direct_i  (direct),
      .segments_i(segment_results),
      .default_i (default_route),
      .req_o     (route_req)
  );

  tcms_tb_watchdog #(.Cycles(MaxCycles)) u_watchdog (.clk_i(clk));

  tcms_lpm_ref   model;
  vector_t       vectors            [$];
  expect_t       in_flight          [$];
  route_expect_t route_in_flight    [$];
  int unsigned   route_errors;
  int unsigned   route_checks;
  int unsigned   route_ops;
  int unsigned   route_vectors_sent;
  int unsigned   model_errors;
  int unsigned   unit_errors;
  int unsigned   model_checks;
  int unsigned   unit_checks;
  int unsigned   unit_ops;
  int unsigned   cycles;
  int unsigned   num_ops;
  int unsigned   reports;

  task automatic model_fail(string text);
    $error("model: %s", text);
    model_errors++;
  endtask

  // Print the first failures of the unit as short cases
  task automatic unit_fail(string text);
    unit_errors++;
    if (reports < MaxReports) begin
      $error("unit: %s", text);
      reports++;
    end
  endtask

  task automatic route_fail(string text);
    route_errors++;
    if (reports < MaxReports) begin
      $error("match: %s", text);
      reports++;
    end
  endtask

  function automatic ref_key_t random_key();
    ref_key_t key;
    case ($urandom_range(
        9
    ))
      0: key = '0;
      1: key = '1;
      2: key = ref_key_t'(1) << $urandom_range(KeyWidth - 1);
      default: key = {$urandom, $urandom};
    endcase
    return key & RefKeyMask;
  endfunction

  // Model CRCs against zlib and the C CRC-32C
  task automatic check_crc(ref_key_t key);
    for (int unsigned level = 0; level < Levels; level++) begin
      bit [31:0] seen, expected;
      seen = ref_node_crc(key, level);
      expected = lpm_node_crc_zlib(key[31:0], key[63:32], KeyWidth, level);
      model_checks++;
      if (seen != expected) begin
        model_fail($sformatf(
                   "node hash of %h level %0d: %h, zlib gives %h", key, level, seen, expected));
      end
    end
    for (int unsigned length = 0; length <= KeyWidth; length++) begin
      bit [31:0] seen, expected;
      seen = ref_route_crc(key, length);
      expected = lpm_route_crc_c(key[31:0], key[63:32], KeyWidth, length);
      model_checks++;
      if (seen != expected) begin
        model_fail(
            $sformatf(
            "route hash of %h length %0d: %h, C CRC-32C gives %h", key, length, seen, expected));
      end
    end
  endtask

  task automatic check_value(string what, bit [31:0] seen, bit [31:0] expected);
    model_checks++;
    if (seen != expected) begin
      model_fail($sformatf("%s: %h, expected %h", what, seen, expected));
    end
  endtask

  // Standard check values of both CRCs
  task automatic check_values();
    byte unsigned text[];
    string digits;
    digits = "123456789";
    text   = new[digits.len()];
    foreach (text[i]) begin
      text[i] = digits[i];
    end
    check_value("model CRC-32 of 123456789", ref_crc_bytes(RefNodePoly, text), 32'hCBF43926);
    check_value("model CRC-32C of 123456789", ref_crc_bytes(RefRoutePoly, text), 32'hE3069283);
    check_value("zlib CRC-32 of 123456789", lpm_text_crc32_zlib(digits), 32'hCBF43926);
    check_value("C CRC-32C of 123456789", lpm_text_crc32c_c(digits), 32'hE3069283);
  endtask

  // Read one vector file; an unreadable file or line fails the test
  task automatic read_vectors(string path);
    int file;
    int line_number;
    int read_count;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      model_fail($sformatf("cannot open vector file %s", path));
      return;
    end
    line_number = 0;
    read_count  = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      string kind;
      vector_t vector;
      int fields;
      bit [63:0] key;
      int amount, bucket0, bucket1, select;
      bit [31:0] crc;
      line_number++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n" || line[0] == " ") begin
        continue;
      end
      // Scan the node and route forms apart, because a short line ends the scan early
      fields = $sscanf(line, "%s", kind);
      select = 0;
      if (kind == "node") begin
        fields =
            $sscanf(line, "%s %h %d %h %d %d %d", kind, key, amount, crc, bucket0, bucket1, select);
      end else begin
        fields = $sscanf(line, "%s %h %d %h %d %d", kind, key, amount, crc, bucket0, bucket1);
      end
      vector.where = $sformatf("%s:%0d", path, line_number);
      vector.node = (kind == "node");
      vector.key = key;
      vector.amount = amount;
      vector.crc = crc;
      vector.bucket0 = bucket0;
      vector.bucket1 = bucket1;
      vector.select = select;
      if (!(kind inside {"node", "route"}) || fields != (vector.node ? 7 : 6) ||
          (key & ~RefKeyMask) != 0 || amount > (vector.node ? Levels - 1 : KeyWidth)) begin
        model_fail($sformatf("%s: unreadable vector line: %s", vector.where, line));
        continue;
      end
      vectors.push_back(vector);
      read_count++;
    end
    $fclose(file);
    $display("read %0d vectors from %s", read_count, path);
    if (read_count == 0) begin
      model_fail($sformatf("no vector in %s", path));
    end
  endtask

  // Model hashes against the vectors
  task automatic check_vectors();
    foreach (vectors[i]) begin
      vector_t vector;
      bit [31:0] crc;
      string text;
      vector = vectors[i];
      if (vector.node) begin
        crc  = ref_node_crc(vector.key, vector.amount);
        text = $sformatf("%s: node hash of %h level %0d", vector.where, vector.key, vector.amount);
        check_value({text, " c"}, crc, vector.crc);
        check_value({text, " b0"}, ref_node_bucket(crc, 0), vector.bucket0);
        check_value({text, " b1"}, ref_node_bucket(crc, 1), vector.bucket1);
        check_value({text, " h"}, ref_node_select(crc), vector.select);
        check_value({text, " zlib"}, lpm_node_crc_zlib(
                    vector.key[31:0], vector.key[63:32], KeyWidth, vector.amount), vector.crc);
      end else begin
        crc = ref_route_crc(vector.key, vector.amount);
        text =
            $sformatf("%s: route hash of %h length %0d", vector.where, vector.key, vector.amount);
        check_value({text, " c"}, crc, vector.crc);
        check_value({text, " b0"}, ref_route_bucket(crc, 0), vector.bucket0);
        check_value({text, " b1"}, ref_route_bucket(crc, 1), vector.bucket1);
        check_value({text, " C CRC-32C"}, lpm_route_crc_c(
                    vector.key[31:0], vector.key[63:32], KeyWidth, vector.amount), vector.crc);
      end
    end
  endtask

  // Drive the ranges of the model onto the port
  task automatic apply_ranges();
    for (int unsigned j = 0; j < Levels; j++) begin
      ranges[j].first = model.range_first(j);
      ranges[j].count = model.range_count(j);
    end
  endtask

  // Random legal ranges, taken through the model's rules
  task automatic random_ranges();
    int unsigned order[$];
    model.reset();
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      void'(model.range_write(j, 0, 0));
      order.push_back(j);
    end
    order.shuffle();
    foreach (order[i]) begin
      for (int unsigned attempt = 0; attempt < 8; attempt++) begin
        int unsigned count, first;
        count = ($urandom_range(3) == 0) ? 0 : 1 << $urandom_range($clog2(Segments));
        first = $urandom_range(Segments - count);
        if (model.range_write(order[i], first, count)) begin
          break;
        end
      end
    end
  endtask

  // One level owns every segment, the others none
  task automatic whole_range(int unsigned level);
    model.reset();
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      void'(model.range_write(j, 0, 0));
    end
    if (!model.range_write(level, 0, Segments)) begin
      model_fail($sformatf("level %0d cannot own every segment", level));
    end
  endtask

  function automatic string ranges_text(expect_t entry);
    string text;
    text = "";
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      text = {text, $sformatf(" %0d:%0d+%0d", j, entry.first[j], entry.count[j])};
    end
    return text;
  endfunction

  // Compare the unit's hashes with the op sent HashLatency cycles earlier
  task automatic check_unit();
    expect_t entry;
    if (in_flight.size() < HashLatency) begin
      return;
    end
    entry = in_flight.pop_front();
    if (!entry.valid) begin
      return;
    end
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      bit [31:0] crc;
      int unsigned bucket0, bucket1, segment;
      int unsigned seen_segment, seen_bucket0, seen_bucket1;
      if (entry.count[j] == 0) begin
        continue;
      end
      crc = ref_node_crc(entry.key, j);
      bucket0 = ref_node_bucket(crc, 0);
      bucket1 = ref_node_bucket(crc, 1);
      segment = entry.first[j] + (ref_node_select(crc) & (entry.count[j] - 1));

      // Take the spec's own figures for a vector's level
      if (entry.vector >= 0 && vectors[entry.vector].amount == j) begin
        bucket0 = vectors[entry.vector].bucket0;
        bucket1 = vectors[entry.vector].bucket1;
        segment = entry.first[j] + (vectors[entry.vector].select & (entry.count[j] - 1));
      end
      unit_checks++;
      if ($isunknown(hashes[j])) begin
        unit_fail($sformatf(
                  "lookup key %h, ranges%s: level %0d hash is unknown (%b)",
                  entry.key,
                  ranges_text(
                      entry
                  ),
                  j,
                  hashes[j]
                  ));
        continue;
      end
      seen_segment = hashes[j].segment;
      seen_bucket0 = hashes[j].bucket[0];
      seen_bucket1 = hashes[j].bucket[1];
      if (seen_segment != segment || seen_bucket0 != bucket0 || seen_bucket1 != bucket1) begin
        unit_fail($sformatf(
                  "lookup key %h, ranges%s: level %0d expected segment %0d b0 %0d b1 %0d, seen segment %0d b0 %0d b1 %0d",
                  entry.key,
                  ranges_text(
                      entry
                  ),
                  j,
                  segment,
                  bucket0,
                  bucket1,
                  seen_segment,
                  seen_bucket0,
                  seen_bucket1
                  ));
      end
    end
  endtask

  // Drive one cycle: a lookup of the key, or nothing
  task automatic drive(bit valid, ref_key_t key, int vector, bit command, bit scramble);
    expect_t entry;
    op = '0;
    entry.valid = valid;
    entry.key = key;
    entry.vector = vector;
    for (int unsigned j = 0; j < Levels; j++) begin
      entry.first[j] = model.range_first(j);
      entry.count[j] = model.range_count(j);
    end
    if (valid) begin
      op.kind = command ? tcms_lpm_pkg::OP_CMD_LOOKUP : tcms_lpm_pkg::OP_LOOKUP;
      op.key  = key[KeyWidth-1:0];
      unit_ops++;
    end
    if (scramble) begin
      op.length = $urandom;
      op.row = $urandom;
      if (!valid) begin
        op.key = {$urandom, $urandom};
      end
    end
    in_flight.push_back(entry);
  endtask

  // Check both units' outputs of the last edge, ahead of the next drive
  task automatic tick();
    @(negedge clk);
    check_unit();
    check_route();
    cycles++;
    if (cycles % ProgressCycles == 0) begin
      $display("[%0t] %0d cycles, %0d lookups, %0d unit errors, %0d route ops, %0d match errors",
               $time, cycles, unit_ops, unit_errors, route_ops, route_errors);
    end
  endtask

  task automatic step(bit valid, ref_key_t key, int vector, bit command, bit scramble);
    tick();
    drive(valid, key, vector, command, scramble);
    drive_route_idle();
  endtask

  // Let every op leave both units before the ranges change
  task automatic drain();
    repeat (HashLatency + MatchLatency + 1) begin
      step(1'b0, '0, -1, 1'b0, 1'b0);
    end
  endtask

  task automatic random_lookups(string name, int unsigned count, int unsigned idle_pct,
                                int unsigned command_pct, bit scramble);
    $display("[%0t] phase %s: %0d cycles, ranges%s", $time, name, count, ranges_now());
    for (int unsigned i = 0; i < count; i++) begin
      bit valid;
      valid = $urandom_range(99) >= idle_pct;
      step(valid, random_key(), -1, $urandom_range(99) < command_pct, scramble);
    end
    drain();
  endtask

  function automatic string ranges_now();
    string text;
    text = "";
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      text = {text, $sformatf(" %0d:%0d+%0d", j, model.range_first(j), model.range_count(j))};
    end
    return text;
  endfunction

  // Compare the match unit's route request with the op sent MatchLatency cycles earlier
  task automatic check_route();
    route_expect_t entry;
    bit [31:0] crc;
    int unsigned bucket0, bucket1, length;
    int unsigned seen_bucket0, seen_bucket1, seen_length;
    ref_key_t prefix, seen_prefix;
    if (route_in_flight.size() < MatchLatency) begin
      return;
    end
    entry = route_in_flight.pop_front();
    if (!entry.valid) begin
      return;
    end
    length = entry.length;
    prefix = ref_mask(entry.key, length);
    crc = ref_route_crc(entry.key, length);
    bucket0 = ref_route_bucket(crc, 0);
    bucket1 = ref_route_bucket(crc, 1);

    // Take the spec's own buckets for a vector
    if (entry.vector >= 0) begin
      bucket0 = vectors[entry.vector].bucket0;
      bucket1 = vectors[entry.vector].bucket1;
    end
    route_checks++;
    if ($isunknown(
            {route_req.kind, route_req.read, route_req.bucket, route_req.prefix, route_req.length}
        )) begin
      route_fail($sformatf(
                 "%s key %h%s: route request is unknown (kind %b read %b b %b prefix %b length %b)",
                 entry.kind.name(),
                 entry.key,
                 entry.stimulus,
                 route_req.kind,
                 route_req.read,
                 route_req.bucket,
                 route_req.prefix,
                 route_req.length
                 ));
      return;
    end
    seen_bucket0 = route_req.bucket[0];
    seen_bucket1 = route_req.bucket[1];
    seen_prefix  = ref_key_t'(route_req.prefix);
    seen_length  = route_req.length;
    // The default route is a register, so only a length of 1 or more reads the table
    if (route_req.kind != entry.kind || route_req.read != (length > 0) || seen_length != length ||
        seen_prefix != prefix || seen_bucket0 != bucket0 || seen_bucket1 != bucket1) begin
      route_fail($sformatf(
                 "%s key %h%s: expected %s read %b prefix %h length %0d b0 %0d b1 %0d, seen %s read %b prefix %h length %0d b0 %0d b1 %0d",
                 entry.kind.name(),
                 entry.key,
                 entry.stimulus,
                 entry.kind.name(),
                 length > 0,
                 prefix,
                 length,
                 bucket0,
                 bucket1,
                 route_req.kind.name(),
                 route_req.read,
                 seen_prefix,
                 seen_length,
                 seen_bucket0,
                 seen_bucket1
                 ));
    end
  endtask

  task automatic clear_route_inputs();
    match_op = '0;
    direct = '0;
    segment_results = '0;
    default_route = '0;
  endtask

  // Fill the level inputs with random entries, with hits only where the unit must ignore them.
  // A level hits in one segment at most, as only its stem's segment is read.
  task automatic scramble_route_inputs(bit hits);
    bit level_hit[Levels];
    direct = '0;
    segment_results = '0;
    level_hit = '{default: 1'b0};
    for (int unsigned d = 0; d < Levels; d++) begin
      direct[d].offset = $urandom;
      direct[d].hit = (hits || d >= DirectLevels) ? $urandom : 1'b0;
    end
    for (int unsigned s = 0; s < Segments; s++) begin
      segment_results[s].level  = $urandom_range(Levels - 1);
      segment_results[s].offset = $urandom;
      if (hits && segment_results[s].level >= DirectLevels &&
          !level_hit[segment_results[s].level] && $urandom_range(
              1
          ) == 1) begin
        segment_results[s].hit = 1'b1;
        level_hit[segment_results[s].level] = 1'b1;
      end
    end
    default_route = {$urandom, $urandom};
  endtask

  // Set one level's match, through a direct level or through one segment
  task automatic set_match(int unsigned length, int unsigned segment, output string text);
    int unsigned level, offset;
    level  = (length - 1) / tcms_lpm_pkg::LevelSpan;
    offset = (length - 1) % tcms_lpm_pkg::LevelSpan;
    if (level < DirectLevels) begin
      direct[level].hit = 1'b1;
      direct[level].offset = offset;
      text = $sformatf(" direct %0d:%0d", level, offset);
    end else begin
      segment_results[segment].hit = 1'b1;
      segment_results[segment].level = level;
      segment_results[segment].offset = offset;
      text = $sformatf(" segment %0d:%0d:%0d", segment, level, offset);
    end
  endtask

  function automatic int unsigned random_length(int unsigned shortest, int unsigned longest);
    case ($urandom_range(
        7
    ))
      0: return shortest;
      1: return longest;
      default: return $urandom_range(longest, shortest);
    endcase
  endfunction

  // Drive one cycle of the match unit. A probe carries its length, a lookup
  // has its deepest match set to the length, optionally under shallower ones.
  task automatic drive_route(bit valid, bit probe, bit command, ref_key_t key, int unsigned length,
                             int vector, bit shallower, bit scramble);
    route_expect_t entry;
    int unsigned deepest_segment;
    string text;
    clear_route_inputs();
    if (scramble) begin
      scramble_route_inputs(probe);
      match_op.row = $urandom;
      match_op.key = {$urandom, $urandom};
      match_op.length = $urandom;
    end
    entry.valid = valid;
    entry.key = key & RefKeyMask;
    entry.length = length;
    entry.vector = vector;
    entry.stimulus = "";
    if (valid && probe) begin
      entry.kind = tcms_lpm_pkg::OP_PROBE;
      match_op.key = key[KeyWidth-1:0];
      match_op.length = length;
      entry.stimulus = $sformatf(" length %0d", length);
    end else if (valid) begin
      entry.kind = command ? tcms_lpm_pkg::OP_CMD_LOOKUP : tcms_lpm_pkg::OP_LOOKUP;
      match_op.key = key[KeyWidth-1:0];
      deepest_segment = $urandom_range(Segments - 1);

      // Add shallower matches in the direct levels and other segments, one segment per level
      if (shallower) begin
        bit level_hit[Levels];
        level_hit = '{default: 1'b0};
        for (int unsigned d = 0; d < DirectLevels && 4 * d + 1 < length; d++) begin
          if ($urandom_range(1) == 1) begin
            set_match(random_length(4 * d + 1, (4 * d + 4 < length) ? 4 * d + 4 : length - 1),
                      deepest_segment, text);
            entry.stimulus = {entry.stimulus, text};
          end
        end
        for (int unsigned s = 0; s < Segments; s++) begin
          int unsigned level;
          level = $urandom_range(Levels - 1);
          if (s == deepest_segment || level < DirectLevels || level >= (length - 1) / 4 ||
              level_hit[level] || $urandom_range(
                  1
              ) == 0) begin
            continue;
          end
          level_hit[level] = 1'b1;
          set_match(random_length(4 * level + 1, 4 * level + 4), s, text);
          entry.stimulus = {entry.stimulus, text};
        end
      end
      set_match(length, deepest_segment, text);
      entry.stimulus = {entry.stimulus, text, " deepest"};
    end
    if (valid) begin
      match_op.kind = entry.kind;
      route_ops++;
    end else begin
      entry.kind = tcms_lpm_pkg::OP_NONE;
    end
    route_in_flight.push_back(entry);
  endtask

  task automatic drive_route_idle();
    drive_route(1'b0, 1'b0, 1'b0, '0, 0, -1, 1'b0, 1'b0);
  endtask

  task automatic route_step(bit valid, bit probe, bit command, ref_key_t key, int unsigned length,
                            int vector, bit shallower, bit scramble);
    tick();
    drive(1'b0, '0, -1, 1'b0, 1'b0);
    drive_route(valid, probe, command, key, length, vector, shallower, scramble);
  endtask

  // Route vectors as probes, and as lookups matched at their length
  task automatic route_vectors(string name, bit probe);
    int unsigned sent;
    $display("[%0t] phase %s", $time, name);
    sent = 0;
    foreach (vectors[i]) begin
      if (vectors[i].node || (!probe && vectors[i].amount == 0)) begin
        continue;
      end
      route_step(1'b1, probe, 1'b0, vectors[i].key, vectors[i].amount, i, 1'b0, 1'b0);
      sent++;
    end
    drain();
    route_vectors_sent += sent;
    $display("%0d route vectors through the match unit", sent);
    if (sent == 0) begin
      route_fail($sformatf("no route vector for phase %s", name));
    end
  endtask

  task automatic random_routes(string name, int unsigned count, int unsigned idle_pct,
                               int unsigned probe_pct, bit shallower, bit scramble);
    int unsigned shortest;
    $display("[%0t] phase %s: %0d cycles", $time, name, count);
    for (int unsigned i = 0; i < count; i++) begin
      bit valid, probe;
      valid = $urandom_range(99) >= idle_pct;
      probe = $urandom_range(99) < probe_pct;
      // Keep a lookup's deepest match in a hashed level unless direct levels take part
      shortest = probe ? 0 : (shallower ? 1 : 4 * DirectLevels + 1);
      route_step(valid, probe, $urandom_range(1), random_key(), random_length(shortest, KeyWidth),
                 -1, shallower, scramble);
    end
    drain();
  endtask

  // Node vectors through the unit, under reset ranges and with the level owning every segment
  task automatic unit_vectors(string name, bit whole);
    int unsigned sent;
    $display("[%0t] phase %s", $time, name);
    sent = 0;
    foreach (vectors[i]) begin
      if (!vectors[i].node || vectors[i].amount < DirectLevels) begin
        continue;
      end
      if (whole) begin
        whole_range(vectors[i].amount);
      end else begin
        model.reset();
      end
      apply_ranges();
      step(1'b1, vectors[i].key, i, 1'b0, 1'b0);
      sent++;
      if (whole) begin
        drain();
      end
    end
    drain();
    $display("%0d node vectors through the unit", sent);
  endtask

  task automatic apply_reset(int unsigned edges);
    op = '0;
    in_flight.delete();
    clear_route_inputs();
    route_in_flight.delete();
    rst_n = 1'b0;
    repeat (edges) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    string failure;
    string path;
    bit have_vectors;
    model_errors = 0;
    unit_errors = 0;
    model_checks = 0;
    unit_checks = 0;
    unit_ops = 0;
    route_errors = 0;
    route_checks = 0;
    route_ops = 0;
    route_vectors_sent = 0;
    clear_route_inputs();
    cycles = 0;
    reports = 0;
    op = '0;
    rst_n = 1'b0;
    model = new();
    apply_ranges();
    if (!$value$plusargs("ops=%d", num_ops)) begin
      num_ops = 20000;
    end
    $display("LPM hash test: %0d-bit keys, %0d levels, %0d direct, %0d segments, %0d ops per mix",
             KeyWidth, Levels, DirectLevels, Segments, num_ops);

    // Check values and random keys against zlib and the C CRC-32C
    $display("[%0t] phase check values and random keys", $time);
    check_values();
    for (int unsigned i = 0; i < 2000; i++) begin
      check_crc(random_key());
    end

    // Vectors typed from the specification, and generated ones
    have_vectors = $value$plusargs("vectors=%s", path);
    if (!have_vectors) begin
      model_fail("no +vectors file given");
    end else begin
      read_vectors(path);
    end
    if ($value$plusargs("gen_vectors=%s", path)) begin
      read_vectors(path);
    end
    check_vectors();
    $display("model: %0d checks, %0d errors", model_checks, model_errors);

    // The unit through its ports
    apply_reset(3);
    model.reset();
    apply_ranges();
    unit_vectors("vectors, reset ranges", 1'b0);
    unit_vectors("vectors, one level on every segment", 1'b1);
    model.reset();
    apply_ranges();
    random_lookups("reset ranges", num_ops, 0, 0, 1'b0);
    random_lookups("reset ranges with gaps", num_ops / 4, 40, 0, 1'b0);
    for (int unsigned set = 0; set < 16; set++) begin
      random_ranges();
      apply_ranges();
      random_lookups($sformatf("random ranges %0d", set), num_ops / 16, 10, 0, 1'b0);
    end
    for (int unsigned j = DirectLevels; j < Levels; j++) begin
      whole_range(j);
      apply_ranges();
      random_lookups($sformatf("level %0d on every segment", j), num_ops / 32, 0, 0, 1'b0);
    end
    model.reset();
    apply_ranges();
    random_lookups("command lookups and other fields", num_ops / 4, 20, 30, 1'b1);

    // Route hashes of the match unit through its ports
    route_vectors("route vectors as probes", 1'b1);
    route_vectors("route vectors as lookups", 1'b0);
    random_routes("random probes", num_ops / 2, 0, 100, 1'b0, 1'b0);
    random_routes("lookups matched in one segment", num_ops / 2, 0, 0, 1'b0, 1'b0);
    random_routes("lookups under shallower matches", num_ops / 4, 10, 0, 1'b1, 1'b0);
    random_routes("probes and lookups with other fields", num_ops / 4, 20, 50, 1'b1, 1'b1);

    // Reset in mid-traffic, then an op in the first cycle after it, for each unit
    $display("[%0t] phase reset in mid-traffic", $time);
    random_ranges();
    apply_ranges();
    for (int unsigned i = 0; i < 50; i++) begin
      step(1'b1, random_key(), -1, 1'b0, 1'b0);
    end
    apply_reset(2);
    drive(1'b1, random_key(), -1, 1'b0, 1'b0);
    drive_route_idle();
    random_lookups("after reset", num_ops / 8, 10, 0, 1'b0);
    $display("[%0t] phase match unit reset in mid-traffic", $time);
    for (int unsigned i = 0; i < 50; i++) begin
      route_step(1'b1, $urandom_range(1), 1'b0, random_key(), random_length(
                 4 * DirectLevels + 1, KeyWidth), -1, 1'b0, 1'b0);
    end
    apply_reset(2);
    drive(1'b0, '0, -1, 1'b0, 1'b0);
    drive_route(1'b1, 1'b1, 1'b0, random_key(), random_length(0, KeyWidth), -1, 1'b0, 1'b0);
    random_routes("match unit after reset", num_ops / 8, 10, 50, 1'b1, 1'b0);

    $display("model: %0d checks, %0d errors; unit: %0d lookups, %0d checks, %0d errors",
             model_checks, model_errors, unit_ops, unit_checks, unit_errors);
    $display("match: %0d ops, %0d route vectors, %0d checks, %0d errors", route_ops,
             route_vectors_sent, route_checks, route_errors);
    failure = $sformatf(
        "%0d model errors, %0d unit errors, %0d match errors",
        model_errors,
        unit_errors,
        route_errors
    );
    finish_test(
        model_errors == 0 && unit_errors == 0 && route_errors == 0 &&
                unit_checks > num_ops && route_checks > num_ops && have_vectors,
        failure);
  end

endmodule

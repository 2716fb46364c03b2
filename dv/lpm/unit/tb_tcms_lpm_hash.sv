// LPM hash testbench

module tb_tcms_lpm_hash;
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_ref_pkg::*;

  localparam int unsigned HashLatency = 1;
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

  tcms_tb_watchdog #(.Cycles(MaxCycles)) u_watchdog (.clk_i(clk));

  tcms_lpm_ref model;
  vector_t     vectors      [$];
  expect_t     in_flight    [$];
  int unsigned model_errors;
  int unsigned unit_errors;
  int unsigned model_checks;
  int unsigned unit_checks;
  int unsigned unit_ops;
  int unsigned cycles;
  int unsigned num_ops;
  int unsigned reports;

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

  task automatic step(bit valid, ref_key_t key, int vector, bit command, bit scramble);
    @(negedge clk);
    check_unit();
    drive(valid, key, vector, command, scramble);
    cycles++;
    if (cycles % ProgressCycles == 0) begin
      $display("[%0t] %0d cycles, %0d lookups, %0d unit errors", $time, cycles, unit_ops,
               unit_errors);
    end
  endtask

  // Let every op leave the unit before the ranges change
  task automatic drain();
    repeat (HashLatency + 1) begin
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

    // Reset in mid-traffic, then a lookup in the first cycle after it
    $display("[%0t] phase reset in mid-traffic", $time);
    random_ranges();
    apply_ranges();
    for (int unsigned i = 0; i < 50; i++) begin
      step(1'b1, random_key(), -1, 1'b0, 1'b0);
    end
    apply_reset(2);
    drive(1'b1, random_key(), -1, 1'b0, 1'b0);
    random_lookups("after reset", num_ops / 8, 10, 0, 1'b0);

    $display("model: %0d checks, %0d errors; unit: %0d lookups, %0d checks, %0d errors",
             model_checks, model_errors, unit_ops, unit_checks, unit_errors);
    if (model_errors != 0) begin
      failure = $sformatf("%0d model errors, %0d unit errors", model_errors, unit_errors);
    end else begin
      failure = $sformatf("%0d unit errors", unit_errors);
    end
    finish_test(model_errors == 0 && unit_errors == 0 && unit_checks > num_ops && have_vectors,
                failure);
  end

endmodule

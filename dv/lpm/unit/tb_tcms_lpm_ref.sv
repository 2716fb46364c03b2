// LPM reference model self-check

module tb_tcms_lpm_ref;
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_ref_pkg::*;

  localparam int unsigned ProgressCommands = 2000;
  localparam int unsigned HopMask = (1 << NextHopWidth) - 1;

  `include "tb_tcms_common.svh"

  // One route of the plain list
  typedef struct {
    ref_key_t    prefix;
    int unsigned length;
    int unsigned next_hop;
  } plain_route_t;

  tcms_lpm_ref model;
  plain_route_t plain[$];
  plain_route_t plain_before[$];
  int unsigned plain_position[string];
  int unsigned plain_stem[string];
  int unsigned checks;
  int unsigned commands;
  int unsigned fulls;
  int unsigned lookups;
  int unsigned num_commands;
  int unsigned num_lookups;
  int unsigned num_routes;

  // Independent placement counts, by bucket name
  int unsigned place_route[string];
  int unsigned place_node[string];
  int unsigned node_bank_of[string];
  int unsigned route_bank_of[string];

  task automatic fail(string text);
    $error("%s", text);
    errors++;
  endtask

  // Top bits of a key, by shifts
  function automatic ref_key_t top_bits(ref_key_t key, int unsigned length);
    if (length == 0) begin
      return '0;
    end
    return (key >> (KeyWidth - length)) & ((64'd1 << length) - 1);
  endfunction

  function automatic bit plain_matches(ref_key_t key, plain_route_t route);
    return top_bits(key, route.length) == top_bits(route.prefix, route.length);
  endfunction

  function automatic ref_key_t random_key();
    ref_key_t key;
    key = {$urandom, $urandom};
    return key & ((KeyWidth == 64) ? '1 : ((64'd1 << KeyWidth) - 1));
  endfunction

  function automatic ref_key_t cut(ref_key_t key, int unsigned length);
    if (length == 0) begin
      return '0;
    end
    return top_bits(key, length) << (KeyWidth - length);
  endfunction

  // Brute-force search over the plain list
  function automatic ref_answer_t plain_lookup(const ref plain_route_t routes[$],
                                               input ref_key_t key);
    ref_answer_t answer;
    int best;
    best   = -1;
    answer = '{hit: 1'b0, is_default: 1'b0, length: 0, next_hop: 0};
    foreach (routes[i]) begin
      if (plain_matches(key, routes[i]) && int'(routes[i].length) > best) begin
        best = routes[i].length;
        answer.hit = 1'b1;
        answer.is_default = (routes[i].length == 0);
        answer.length = routes[i].length;
        answer.next_hop = routes[i].next_hop;
      end
    end
    return answer;
  endfunction

  function automatic int plain_index(ref_key_t key, int unsigned length);
    string name;
    name = route_name(key, length);
    return plain_position.exists(name) ? int'(plain_position[name]) : -1;
  endfunction

  // Add or drop one route of the plain list
  function automatic void plain_add(plain_route_t route);
    plain_position[route_name(route.prefix, route.length)] = plain.size();
    plain.push_back(route);
    if (route.length != 0) begin
      plain_stem[stem_name(route.prefix, route.length)] =
          count_of(plain_stem, stem_name(route.prefix, route.length)) + 1;
    end
  endfunction

  function automatic void plain_drop(int unsigned index);
    plain_route_t route;
    string stem;
    route = plain[index];
    plain_position.delete(route_name(route.prefix, route.length));
    if (index != plain.size() - 1) begin
      plain[index] = plain[plain.size()-1];
      plain_position[route_name(plain[index].prefix, plain[index].length)] = index;
    end
    void'(plain.pop_back());
    if (route.length != 0) begin
      stem = stem_name(route.prefix, route.length);
      plain_stem[stem]--;
      if (plain_stem[stem] == 0) begin
        plain_stem.delete(stem);
      end
    end
  endfunction

  task automatic plain_empty();
    plain.delete();
    plain_position.delete();
    plain_stem.delete();
    place_route.delete();
    place_node.delete();
    node_bank_of.delete();
    route_bank_of.delete();
  endtask

  function automatic bit same_answer(ref_answer_t a, ref_answer_t b);
    return a.hit == b.hit && a.is_default == b.is_default && a.length == b.length &&
        a.next_hop == b.next_hop;
  endfunction

  function automatic string answer_text(ref_answer_t a);
    return $sformatf("hit %0d default %0d length %0d next hop %h", a.hit, a.is_default, a.length,
                     a.next_hop);
  endfunction

  function automatic string result_text(ref_result_t r);
    return $sformatf(
        "%s hit %0d default %0d length %0d next hop %h",
        r.code.name(),
        r.hit,
        r.is_default,
        r.length,
        r.next_hop
    );
  endfunction

  task automatic check_result(string what, ref_result_t seen, ref_result_t expected);
    checks++;
    if (seen.code != expected.code || seen.hit != expected.hit ||
        seen.is_default != expected.is_default || seen.length != expected.length ||
        seen.next_hop != expected.next_hop) begin
      fail($sformatf(
           "%s: model gives %s, expected %s", what, result_text(seen), result_text(expected)));
    end
  endtask

  task automatic check_value(string what, int unsigned seen, int unsigned expected);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s: model gives %0d, expected %0d", what, seen, expected));
    end
  endtask

  function automatic ref_result_t make_result(ref_code_e code, bit hit, int unsigned length,
                                              int unsigned next_hop);
    ref_result_t result;
    result = '{code: code, hit: hit, is_default: 1'b0, length: length, next_hop: next_hop};
    return result;
  endfunction

  // Bucket names of the placement rule
  function automatic string route_bucket_name(ref_key_t prefix, int unsigned length,
                                              int unsigned bank);
    bit [31:0] crc;
    crc = ref_route_crc(prefix, length);
    return $sformatf("%0d.%0d", bank, (crc >> (bank * $clog2(RouteBuckets))) % RouteBuckets);
  endfunction

  function automatic int unsigned stem_segment(ref_key_t stem, int unsigned level);
    bit [31:0] crc;
    int unsigned bits;
    crc  = ref_node_crc(stem, level);
    bits = (crc >> (2 * $clog2(SegmentBuckets))) % Segments;
    return model.range_first(level) + (bits % model.range_count(level));
  endfunction

  function automatic string node_bucket_name(ref_key_t stem, int unsigned level, int unsigned bank);
    bit [31:0] crc;
    crc = ref_node_crc(stem, level);
    return $sformatf(
        "%0d.%0d.%0d",
        stem_segment(
            stem, level
        ),
        bank,
        (crc >> (bank * $clog2(
            SegmentBuckets
        ))) % SegmentBuckets
    );
  endfunction

  function automatic string route_name(ref_key_t prefix, int unsigned length);
    return $sformatf("%0d/%h", length, top_bits(prefix, length));
  endfunction

  function automatic string stem_name(ref_key_t prefix, int unsigned length);
    int unsigned level;
    level = (length - 1) / 4;
    return $sformatf("%0d/%h", level, top_bits(prefix, 4 * level));
  endfunction

  function automatic int unsigned count_of(const ref int unsigned counts[string],
                                           input string name);
    return counts.exists(name) ? counts[name] : 0;
  endfunction

  function automatic int unsigned routes_in_level(int unsigned level);
    int unsigned count;
    count = 0;
    foreach (plain[i]) begin
      if (plain[i].length != 0 && (plain[i].length - 1) / 4 == level) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit stem_used(ref_key_t prefix, int unsigned length);
    return plain_stem.exists(stem_name(prefix, length));
  endfunction

  // Expected insert outcome by the placement rule, then apply it to the plain side
  function automatic ref_result_t plain_insert(ref_key_t key, int unsigned length,
                                               int unsigned next_hop);
    int index;
    int unsigned level;
    string r0, r1, n0, n1, stem;
    bit need_node;
    int unsigned bank;
    plain_route_t route;
    index = plain_index(key, length);
    if (index >= 0) begin
      ref_result_t result;
      result = make_result(REF_REPLACED, 1'b1, length, plain[index].next_hop);
      plain[index].next_hop = next_hop & HopMask;
      return result;
    end
    if (length != 0) begin
      level = (length - 1) / 4;
      r0 = route_bucket_name(key, length, 0);
      r1 = route_bucket_name(key, length, 1);
      if (count_of(place_route, r0) == RouteWays && count_of(place_route, r1) == RouteWays) begin
        return make_result(REF_FULL, 1'b0, 0, 0);
      end
      need_node = level >= DirectLevels && !stem_used(key, length);
      if (need_node) begin
        if (model.range_count(level) == 0) begin
          return make_result(REF_FULL, 1'b0, 0, 0);
        end
        n0 = node_bucket_name(cut(key, 4 * level), level, 0);
        n1 = node_bucket_name(cut(key, 4 * level), level, 1);
        if (count_of(
                place_node, n0
            ) == SegmentWays && count_of(
                place_node, n1
            ) == SegmentWays) begin
          return make_result(REF_FULL, 1'b0, 0, 0);
        end
        stem = stem_name(key, length);
        bank = (count_of(place_node, n1) < count_of(place_node, n0)) ? 1 : 0;
        place_node[bank?n1 : n0] = count_of(place_node, bank ? n1 : n0) + 1;
        node_bank_of[stem] = bank;
      end
      bank = (count_of(place_route, r1) < count_of(place_route, r0)) ? 1 : 0;
      place_route[bank?r1 : r0] = count_of(place_route, bank ? r1 : r0) + 1;
      route_bank_of[route_name(key, length)] = bank;
    end
    route = '{prefix: cut(key, length), length: length, next_hop: next_hop & HopMask};
    plain_add(route);
    return make_result(REF_ADDED, 1'b0, 0, 0);
  endfunction

  function automatic ref_result_t plain_remove(ref_key_t key, int unsigned length);
    int index;
    int unsigned level;
    int unsigned bank;
    string name;
    ref_result_t result;
    index = plain_index(key, length);
    if (index < 0) begin
      return make_result(REF_NOT_FOUND, 1'b0, 0, 0);
    end
    result = make_result(REF_DELETED, 1'b1, length, plain[index].next_hop);
    plain_drop(index);
    if (length != 0) begin
      level = (length - 1) / 4;
      name  = route_name(key, length);
      bank  = route_bank_of[name];
      place_route[route_bucket_name(key, length, bank)]--;
      route_bank_of.delete(name);
      if (level >= DirectLevels && !stem_used(key, length)) begin
        name = stem_name(key, length);
        bank = node_bank_of[name];
        place_node[node_bucket_name(cut(key, 4*level), level, bank)]--;
        node_bank_of.delete(name);
      end
    end
    return result;
  endfunction

  function automatic ref_result_t plain_find(ref_key_t key, int unsigned length);
    int index;
    index = plain_index(key, length);
    if (index < 0) begin
      return make_result(REF_NOT_FOUND, 1'b0, 0, 0);
    end
    return make_result(REF_FOUND, 1'b1, length, plain[index].next_hop);
  endfunction

  // Reads by the RAM reads rule, from the plain list
  function automatic int unsigned plain_lookup_reads(ref_key_t key);
    int unsigned reads;
    ref_answer_t answer;
    reads = 0;
    for (int unsigned j = 0; j < Levels; j++) begin
      if (routes_in_level(j) != 0) begin
        reads += (j < DirectLevels) ? 1 : 2 * RefNodeColumns;
      end
    end
    answer = plain_lookup(plain, key);
    if (answer.hit && answer.length != 0) begin
      reads += 2 * RefRouteColumns;
    end
    return reads;
  endfunction

  function automatic int unsigned plain_probe_reads(int unsigned length);
    int unsigned level;
    if (length == 0) begin
      return 0;
    end
    level = (length - 1) / 4;
    if (routes_in_level(level) == 0) begin
      return 2 * RefRouteColumns;
    end
    return ((level < DirectLevels) ? 1 : 2 * RefNodeColumns) + 2 * RefRouteColumns;
  endfunction

  // Compare one lookup
  task automatic check_lookup(ref_key_t key);
    ref_answer_t seen, expected;
    seen = model.lookup(key);
    expected = plain_lookup(plain, key);
    checks++;
    lookups++;
    if (!same_answer(seen, expected)) begin
      fail($sformatf(
           "lookup %h: model gives %s, expected %s", key, answer_text(seen), answer_text(expected)
           ));
    end
  endtask

  task automatic check_lookup_before(ref_key_t key);
    ref_answer_t seen, expected;
    seen = model.lookup_before(key);
    expected = plain_lookup(plain_before, key);
    checks++;
    if (!same_answer(seen, expected)) begin
      fail($sformatf(
           "lookup_before %h: model gives %s, expected %s",
           key,
           answer_text(
               seen
           ),
           answer_text(
               expected
           )
           ));
    end
  endtask

  // Compare every count with the plain list
  task automatic check_counts();
    int unsigned stems[Levels][string];
    int unsigned segments[Segments];
    int unsigned routes;
    bit has_default;
    routes = 0;
    has_default = 1'b0;
    foreach (segments[s]) begin
      segments[s] = 0;
    end
    foreach (plain[i]) begin
      if (plain[i].length == 0) begin
        has_default = 1'b1;
      end else begin
        int unsigned level;
        string name;
        level = (plain[i].length - 1) / 4;
        name  = stem_name(plain[i].prefix, plain[i].length);
        routes++;
        if (!stems[level].exists(name)) begin
          stems[level][name] = 1;
          if (level >= DirectLevels) begin
            segments[stem_segment(cut(plain[i].prefix, 4*level), level)]++;
          end
        end
      end
    end
    check_value("ROUTES", model.routes(), routes);
    check_value("STATUS.DEFAULT", model.default_set(), has_default);
    check_value("stored_count", model.stored_count(), plain.size());
    for (int unsigned j = 0; j < Levels; j++) begin
      check_value($sformatf("NODES_%0d", j), model.nodes(j), stems[j].size());
    end
    for (int unsigned s = 0; s < Segments; s++) begin
      check_value($sformatf("SEGMENT_NODES_%0d", s), model.segment_nodes(s), segments[s]);
    end
  endtask

  // Enumerate the stored routes and find each in the plain list
  task automatic check_sweep();
    int unsigned seen[string];
    for (int unsigned i = 0; i < model.stored_count(); i++) begin
      ref_key_t key;
      int unsigned length, next_hop;
      int index;
      string name;
      model.stored_at(i, key, length, next_hop);
      name  = route_name(key, length);
      index = plain_index(key, length);
      checks++;
      if (seen.exists(name)) begin
        fail($sformatf("stored_at %0d: route %s listed twice", i, name));
      end else if (index < 0) begin
        fail($sformatf("stored_at %0d: route %s is not stored", i, name));
      end else if (plain[index].next_hop != next_hop || cut(key, length) != key) begin
        fail($sformatf(
             "stored_at %0d: route %s key %h next hop %h, expected %h",
             i,
             name,
             key,
             next_hop,
             plain[index].next_hop
             ));
      end
      seen[name] = 1;
    end
    check_value("routes in the sweep", seen.size(), plain.size());
  endtask

  // Route lengths: half at the favored lengths, the rest uniform
  function automatic int unsigned random_length();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return KeyWidth;
      2, 3: return (KeyWidth == 64) ? 48 : (KeyWidth == 32) ? 24 : 8;
      4: return (KeyWidth == 64) ? 64 : (KeyWidth == 32) ? 16 : 4;
      default: return $urandom_range(KeyWidth);
    endcase
  endfunction

  // Keys: a stored prefix with a random tail, or random
  function automatic ref_key_t near_key();
    ref_key_t key;
    key = random_key();
    if (plain.size() != 0 && $urandom_range(3) != 0) begin
      plain_route_t route;
      route = plain[$urandom_range(plain.size()-1)];
      if (route.length != 0) begin
        key = cut(route.prefix, route.length) | (key & ((64'd1 << (KeyWidth - route.length)) - 1));
      end
    end
    return key;
  endfunction

  // Command operands near the stored set
  task automatic random_operands(output ref_key_t key, output int unsigned length);
    length = random_length();
    key = near_key();
    if (plain.size() != 0 && $urandom_range(2) == 0) begin
      plain_route_t route;
      route = plain[$urandom_range(plain.size()-1)];
      key   = route.prefix | (random_key() & ((64'd1 << (KeyWidth - route.length)) - 1));
      case ($urandom_range(
          2
      ))
        0: length = route.length;
        1: length = $urandom_range(route.length);
        default: length = $urandom_range(KeyWidth, route.length);
      endcase
    end
  endtask

  // One command on both sides
  task automatic run_command(int unsigned insert_pct, int unsigned delete_pct);
    ref_key_t key;
    int unsigned length;
    int unsigned hop;
    int unsigned choice;
    ref_result_t seen, expected;
    int unsigned probe_expected;
    string what;
    random_operands(key, length);
    hop = $urandom;
    choice = $urandom_range(99);
    plain_before = plain;
    probe_expected = plain_probe_reads(length);
    checks++;
    if (model.probe_reads(key, length) != probe_expected) begin
      fail($sformatf(
           "probe_reads %h/%0d: model gives %0d, expected %0d",
           key,
           length,
           model.probe_reads(
               key, length
           ),
           probe_expected
           ));
    end
    if (choice < insert_pct) begin
      what = $sformatf("INSERT %h/%0d %h", key, length, hop & HopMask);
      seen = model.insert(key, length, hop);
      expected = plain_insert(key, length, hop);
    end else if (choice < insert_pct + delete_pct) begin
      what = $sformatf("DELETE %h/%0d", key, length);
      seen = model.remove(key, length);
      expected = plain_remove(key, length);
    end else if (choice < insert_pct + delete_pct + 10) begin
      what = $sformatf("LOOKUP %h", key);
      seen = model.lookup_command(key);
      expected = '{code: REF_DONE, hit: 1'b0, is_default: 1'b0, length: 0, next_hop: 0};
      begin
        ref_answer_t answer;
        answer = plain_lookup(plain, key);
        expected.hit = answer.hit;
        expected.is_default = answer.is_default;
        expected.length = answer.length;
        expected.next_hop = answer.next_hop;
      end
    end else begin
      what = $sformatf("FIND %h/%0d", key, length);
      seen = model.find(key, length);
      expected = plain_find(key, length);
    end
    check_result(what, seen, expected);
    if (seen.code == REF_FULL) begin
      fulls++;
    end
    checks++;
    if (model.changes(seen) != (expected.code inside {REF_ADDED, REF_REPLACED, REF_DELETED})) begin
      fail($sformatf("%s: changes() gives %0d", what, model.changes(seen)));
    end

    // Check the answers on both sides of a change
    if (model.changes(seen)) begin
      check_lookup_before(key);
      check_lookup_before(cut(key, length));
      for (int unsigned i = 0; i < 4; i++) begin
        ref_key_t near;
        near = near_key();
        check_lookup_before(near);
        check_lookup(near);
      end
    end
    commands++;
  endtask

  // Random commands against the plain list
  task automatic random_phase(string name, int unsigned count, int unsigned insert_pct,
                              int unsigned delete_pct);
    $display("[%0t] phase %s: %0d commands", $time, name, count);
    for (int unsigned i = 0; i < count; i++) begin
      run_command(insert_pct, delete_pct);
      for (int unsigned k = 0; k < 4; k++) begin
        ref_key_t key;
        key = near_key();
        check_lookup(key);
        if (k == 0) begin
          check_value($sformatf("lookup_reads %h", key), model.lookup_reads(key),
                      plain_lookup_reads(key));
        end
      end
      if (i % 50 == 0) begin
        check_counts();
      end
      if ((i + 1) % ProgressCommands == 0) begin
        $display("[%0t] %0d commands, %0d routes, %0d refused as full, %0d checks, %0d errors",
                 $time, i + 1, plain.size(), fulls, checks, errors);
      end
    end
    check_counts();
    check_sweep();
  endtask

  task automatic start_over();
    model.reset();
    plain_empty();
  endtask

  // Reset ranges of the build
  task automatic check_reset_ranges();
    for (int unsigned j = 0; j < Levels; j++) begin
      int unsigned first, count;
      first = 0;
      count = 0;
      if (j >= DirectLevels && j - DirectLevels < Segments) begin
        first = j - DirectLevels;
        count = 1;
      end
      check_value($sformatf("RANGE_%0d first", j), model.range_first(j), first);
      check_value($sformatf("RANGE_%0d count", j), model.range_count(j), count);
    end
  endtask

  task automatic check_range(int unsigned level, int unsigned first, int unsigned count, bit taken);
    int unsigned old_first, old_count;
    bit seen;
    old_first = model.range_first(level);
    old_count = model.range_count(level);
    seen = model.range_write(level, first, count);
    check_value($sformatf("range write level %0d first %0d count %0d", level, first, count), seen,
                taken);
    if (!taken) begin
      check_value("first after a refusal", model.range_first(level), old_first);
      check_value("count after a refusal", model.range_count(level), old_count);
    end else begin
      check_value("first after the write", model.range_first(level), first);
      check_value("count after the write", model.range_count(level), count);
    end
  endtask

  // Insert routes of one length with random prefixes, each checked
  task automatic insert_many(int unsigned length, int unsigned count, output int unsigned added,
                             output int unsigned first_full);
    added = 0;
    first_full = 0;
    for (int unsigned i = 0; i < count; i++) begin
      ref_key_t key;
      ref_result_t seen, expected;
      key = random_key();
      seen = model.insert(key, length, i);
      expected = plain_insert(key, length, i);
      check_result($sformatf("INSERT %h/%0d", key, length), seen, expected);
      if (seen.code == REF_ADDED) begin
        added++;
      end
      if (seen.code == REF_FULL && first_full == 0) begin
        first_full = added + 1;
      end
    end
  endtask

  // Level ranges rules, the large build's directed case among them
  task automatic range_phase();
    int unsigned last;
    int unsigned added, first_full;
    $display("[%0t] phase ranges", $time);
    start_over();
    check_reset_ranges();
    last = Levels - 1;

    // Refusals of every rule
    check_range(0, 0, 0, DirectLevels == 0 && Levels > 0 && Segments > 0);
    start_over();
    if (DirectLevels > 0) begin
      check_range(DirectLevels - 1, Segments - 1, 1, 1'b0);
    end
    check_range(Levels, 0, 0, 1'b0);
    check_range(last, Segments, 1, 1'b0);
    check_range(last, Segments - 1, 2, 1'b0);
    check_range(last, Segments + 1, 0, 1'b0);
    check_range(last, Segments, 0, 1'b1);
    check_range(last, 0, 3, 1'b0);
    check_range(last, 0, 0, 1'b1);
    start_over();

    if (KeyWidth == 64) begin
      check_range(15, 0, 0, 1'b1);
      // Levels 4 to 14 own 0 to 10, level 15 is empty
      check_range(15, 12, 8, 1'b0);
      check_range(15, 15, 2, 1'b0);
      check_range(15, 14, 4, 1'b0);
      check_range(15, 12, 3, 1'b0);
      check_range(15, 10, 2, 1'b0);
      check_range(15, 8, 8, 1'b0);
      check_range(15, 0, 16, 1'b0);
      check_range(15, 11, 1, 1'b1);

      // A level that holds a node keeps its range
      check_result("INSERT /64", model.insert(64'h2001_0DB8_85A3_0001, 64, 1), plain_insert(
                   64'h2001_0DB8_85A3_0001, 64, 1));
      check_range(15, 12, 4, 1'b0);
      check_range(15, 0, 0, 1'b0);
      check_result("DELETE /64", model.remove(64'h2001_0DB8_85A3_0001, 64), plain_remove(
                   64'h2001_0DB8_85A3_0001, 64));
      check_range(15, 12, 4, 1'b1);
      check_range(14, 12, 1, 1'b0);
      check_range(14, 11, 2, 1'b0);
      check_range(14, 10, 2, 1'b1);

      // Routes of the moved level land in its own segments and are found
      insert_many(64, 1500, added, first_full);
      $display("level 15 on segments 12 to 15: %0d of 1500 routes added", added);
      check_value("routes added to level 15", added, 1500);
      for (int unsigned s = 0; s < 12; s++) begin
        check_value($sformatf("SEGMENT_NODES_%0d", s), model.segment_nodes(s), 0);
      end
      check_value("nodes of segments 12 to 15", model.segment_nodes(12) + model.segment_nodes(13
                  ) + model.segment_nodes(14) + model.segment_nodes(15), model.nodes(15));
      foreach (plain[i]) begin
        check_lookup(plain[i].prefix);
      end
      check_counts();
      check_range(15, 12, 4, 1'b0);
      model.clear();
      plain_empty();
      check_value("RANGE_15 first after CLEAR", model.range_first(15), 12);
      check_value("RANGE_15 count after CLEAR", model.range_count(15), 4);
      check_range(15, 8, 8, 1'b0);
      check_range(14, 0, 0, 1'b1);
      check_range(15, 8, 8, 1'b0);
      check_range(13, 0, 0, 1'b1);
      check_range(12, 0, 0, 1'b1);
      check_range(11, 0, 0, 1'b1);
      check_range(15, 8, 8, 1'b1);
      model.reset();
      check_reset_ranges();
    end

    if (KeyWidth == 32) begin
      // Every segment is owned after reset
      check_range(7, 0, 2, 1'b0);
      check_range(6, 2, 2, 1'b0);
      check_range(6, 0, 0, 1'b1);
      check_range(7, 2, 2, 1'b1);
      check_range(5, 2, 1, 1'b0);
      insert_many(32, 600, added, first_full);
      check_value("routes added to level 7", added, 600);
      check_value("nodes of segments 2 and 3", model.segment_nodes(2) + model.segment_nodes(3),
                  model.nodes(7));
      check_value("SEGMENT_NODES_2 in use", model.segment_nodes(2) > 0, 1);
      check_value("SEGMENT_NODES_3 in use", model.segment_nodes(3) > 0, 1);
      foreach (plain[i]) begin
        check_lookup(plain[i].prefix);
      end
      check_counts();
      insert_many(28, 10, added, first_full);
      check_value("level 6 without segments", first_full, 1);
    end

    if (KeyWidth == 12) begin
      // Level 2 owns nothing after reset
      check_range(2, 0, 1, 1'b0);
      check_range(2, 1, 1, 1'b0);
      check_range(2, 0, 2, 1'b0);
      check_range(2, 2, 0, 1'b1);
      check_range(2, 3, 0, 1'b0);
      check_range(0, 0, 0, 1'b1);
      check_range(2, 0, 2, 1'b0);
      check_range(1, 0, 0, 1'b1);
      check_range(2, 0, 2, 1'b1);
      check_range(0, 0, 1, 1'b0);
      check_range(1, 1, 1, 1'b0);
    end
    start_over();
  endtask

  // FULL by reasoning on the formal geometry: 2 buckets of 2 ways per bank
  task automatic formal_full_phase();
    ref_key_t keys[$];
    int unsigned lengths[$];
    ref_key_t stems[$];
    int unsigned pair_routes[4];
    bit [31:0] crc;
    int unsigned b0, b1;
    int unsigned pair;
    $display("[%0t] phase full on 2 x 2 buckets", $time);
    start_over();

    // Route table: five level-0 routes on the most used pair of route buckets
    pair_routes = '{0, 0, 0, 0};
    for (int unsigned length = 1; length <= 4; length++) begin
      for (int unsigned v = 0; v < (1 << length); v++) begin
        crc = ref_route_crc(ref_key_t'(v) << (KeyWidth - length), length);
        pair_routes[2*ref_route_bucket(crc, 1)+ref_route_bucket(crc, 0)]++;
      end
    end
    pair = 0;
    for (int unsigned p = 1; p < 4; p++) begin
      if (pair_routes[p] > pair_routes[pair]) begin
        pair = p;
      end
    end
    b0 = pair % 2;
    b1 = pair / 2;
    for (int unsigned length = 1; length <= 4; length++) begin
      for (int unsigned v = 0; v < (1 << length) && keys.size() < 5; v++) begin
        ref_key_t key;
        key = ref_key_t'(v) << (KeyWidth - length);
        crc = ref_route_crc(key, length);
        if (ref_route_bucket(crc, 0) == b0 && ref_route_bucket(crc, 1) == b1) begin
          keys.push_back(key);
          lengths.push_back(length);
        end
      end
    end
    check_value("level-0 routes on one pair of route buckets", keys.size(), 5);
    for (int unsigned i = 0; i < 4; i++) begin
      check_result($sformatf("INSERT %h/%0d, route %0d", keys[i], lengths[i], i), model.insert(
                   keys[i], lengths[i], i), make_result(REF_ADDED, 1'b0, 0, 0));
      // Bank 0 on a tie, then the emptier bank
      check_value("route bank 0 fill", model.route_bucket_fill(0, b0), (i + 2) / 2);
      check_value("route bank 1 fill", model.route_bucket_fill(1, b1), (i + 1) / 2);
    end
    check_result("INSERT fifth on full buckets", model.insert(keys[4], lengths[4], 4), make_result(
                 REF_FULL, 1'b0, 0, 0));
    check_result("INSERT of a stored route on full buckets", model.insert(keys[1], lengths[1], 9),
                 make_result(REF_REPLACED, 1'b1, lengths[1], 1));
    check_result("INSERT of the default route", model.insert('0, 0, 5), make_result(
                 REF_ADDED, 1'b0, 0, 0));
    check_value("ROUTES", model.routes(), 4);
    check_value("NODES_0", model.nodes(0), 1);
    check_value("SEGMENT_NODES_0", model.segment_nodes(0), 1);

    // Free a way of bank 0, so the fifth goes there
    check_result("DELETE first", model.remove(keys[0], lengths[0]), make_result(
                 REF_DELETED, 1'b1, lengths[0], 0));
    check_value("route bank 0 fill", model.route_bucket_fill(0, b0), 1);
    check_result("INSERT fifth after DELETE", model.insert(keys[4], lengths[4], 4), make_result(
                 REF_ADDED, 1'b0, 0, 0));
    check_value("route bank 0 fill", model.route_bucket_fill(0, b0), 2);
    check_value("route bank 1 fill", model.route_bucket_fill(1, b1), 2);
    check_result("INSERT first again", model.insert(keys[0], lengths[0], 0), make_result(
                 REF_FULL, 1'b0, 0, 0));
    check_value("ROUTES", model.routes(), 4);

    // Level 2 owns no segment after reset
    check_result("INSERT /12 without segments", model.insert(12'hABC, 12, 1), make_result(
                 REF_FULL, 1'b0, 0, 0));
    check_result("INSERT /9 without segments", model.insert(12'hABC, 9, 1), make_result(
                 REF_FULL, 1'b0, 0, 0));

    // Node entries: level 2 on segment 0, five stems on one pair of node buckets
    start_over();
    check_range(0, 0, 0, 1'b1);
    check_range(2, 0, 1, 1'b1);
    for (int unsigned v = 0; v < 256 && stems.size() < 5; v++) begin
      ref_key_t stem;
      stem = ref_key_t'(v) << (KeyWidth - 8);
      crc  = ref_node_crc(stem, 2);
      if (stems.size() == 0) begin
        b0 = ref_node_bucket(crc, 0);
        b1 = ref_node_bucket(crc, 1);
      end
      if (ref_node_bucket(crc, 0) == b0 && ref_node_bucket(crc, 1) == b1) begin
        stems.push_back(stem);
      end
    end
    check_value("level-2 stems on one pair of node buckets", stems.size(), 5);

    // Each stem gets one route whose route buckets still have room
    for (int unsigned i = 0; i < stems.size(); i++) begin
      ref_key_t key;
      int unsigned length;
      ref_result_t seen;
      bit placed;
      placed = 1'b0;
      for (int unsigned v = 0; v < 16 && !placed; v++) begin
        length = 9 + v % 4;
        key = stems[i] | (ref_key_t'(v) & ((64'd1 << (KeyWidth - 8)) - 1));
        key = ref_mask(key, length);
        crc = ref_route_crc(key, length);
        if (model.route_bucket_fill(
                0, ref_route_bucket(crc, 0)
            ) < RouteWays || model.route_bucket_fill(
                1, ref_route_bucket(crc, 1)
            ) < RouteWays) begin
          placed = 1'b1;
        end
      end
      check_value($sformatf("stem %0d has a route with room", i), placed, 1);
      seen = model.insert(key, length, i);
      if (i < 4) begin
        check_result($sformatf("INSERT %h/%0d, stem %0d", key, length, i), seen, make_result(
                     REF_ADDED, 1'b0, 0, 0));
        check_value("node bank 0 fill", model.segment_bucket_fill(0, 0, b0), (i + 2) / 2);
        check_value("node bank 1 fill", model.segment_bucket_fill(0, 1, b1), (i + 1) / 2);
        check_value("NODES_2", model.nodes(2), i + 1);
        check_value("SEGMENT_NODES_0", model.segment_nodes(0), i + 1);
      end else begin
        check_result($sformatf("INSERT %h/%0d on full node buckets", key, length), seen,
                     make_result(REF_FULL, 1'b0, 0, 0));
        check_value("NODES_2 after FULL", model.nodes(2), 4);
        check_value("ROUTES after FULL", model.routes(), 4);
      end
    end

    // A route under a stored stem needs no node entry
    begin
      ref_key_t key;
      bit placed;
      placed = 1'b0;
      for (int unsigned v = 0; v < 8 && !placed; v++) begin
        key = stems[0] | (ref_key_t'(v) << 1);
        crc = ref_route_crc(key, 11);
        if (!model.find(
            key
            ,
            11
            ).hit && (model.route_bucket_fill(
                0, ref_route_bucket(crc, 0)
            ) < RouteWays || model.route_bucket_fill(
                1, ref_route_bucket(crc, 1)
            ) < RouteWays)) begin
          placed = 1'b1;
        end
      end
      check_value("a route under a stored stem has room", placed, 1);
      check_result("INSERT under a stored stem", model.insert(key, 11, 7), make_result(
                   REF_ADDED, 1'b0, 0, 0));
      check_value("NODES_2 unchanged", model.nodes(2), 4);
      check_value("SEGMENT_NODES_0 unchanged", model.segment_nodes(0), 4);
      check_result("DELETE under a stored stem", model.remove(key, 11), make_result(
                   REF_DELETED, 1'b1, 11, 7));
      check_value("NODES_2 still", model.nodes(2), 4);
      check_value("ROUTES back", model.routes(), 4);
    end

    // Level 0 owns nothing now
    check_result("INSERT /4 without segments", model.insert(12'hABC, 4, 1), make_result(
                 REF_FULL, 1'b0, 0, 0));
    check_result("INSERT /0 always", model.insert(12'hABC, 0, 1), make_result(REF_ADDED, 1'b0, 0, 0
                 ));
    start_over();
  endtask

  // Directed nested routes, the default route and DELETE under a shorter route
  task automatic directed_phase();
    ref_key_t key;
    int unsigned l_short, l_mid, l_long;
    ref_answer_t answer;
    $display("[%0t] phase directed", $time);
    start_over();
    key = random_key();
    l_short = KeyWidth / 4;
    l_mid = KeyWidth / 2;
    l_long = KeyWidth;
    answer = model.lookup(key);
    check_value("miss on an empty set", answer.hit, 0);
    check_value("reads on an empty set", model.lookup_reads(key), 0);
    check_result("DELETE /0 empty", model.remove(key, 0), plain_remove(key, 0));
    check_result("INSERT /0", model.insert(key, 0, 32'h1_0007), plain_insert(key, 0, 32'h1_0007));
    check_lookup(key);
    answer = model.lookup(~key);
    check_value("default answers", answer.is_default, 1);
    check_value("default next hop, cut to its width", answer.next_hop, 32'h0007 & HopMask);
    check_result("INSERT /0 again", model.insert(key, 0, 8), plain_insert(key, 0, 8));
    check_result("FIND /0", model.find(~key, 0), plain_find(~key, 0));
    check_result("INSERT short", model.insert(key, l_short, 1), plain_insert(key, l_short, 1));
    check_result("INSERT mid", model.insert(key, l_mid, 2), plain_insert(key, l_mid, 2));
    check_result("INSERT long", model.insert(key, l_long, 3), plain_insert(key, l_long, 3));
    check_lookup(key);
    check_lookup(key ^ 64'd1);
    check_lookup(key ^ (64'd1 << (KeyWidth - l_mid)));
    check_lookup(key ^ (64'd1 << (KeyWidth - 1)));
    check_value("reads of a long match", model.lookup_reads(key), plain_lookup_reads(key));
    check_value("reads of a default match", model.lookup_reads(key ^ (64'd1 << (KeyWidth - 1))),
                plain_lookup_reads(key ^ (64'd1 << (KeyWidth - 1))));
    check_result("FIND with other low bits", model.find(key ^ 64'd1, l_mid), plain_find(
                 key ^ 64'd1, l_mid));
    plain_before = plain;
    check_result("DELETE mid", model.remove(key ^ 64'd1, l_mid), plain_remove(key ^ 64'd1, l_mid));
    check_lookup(key ^ (64'd1 << (KeyWidth - l_mid)));
    check_lookup_before(key ^ (64'd1 << (KeyWidth - l_mid)));
    check_result("DELETE mid again", model.remove(key, l_mid), plain_remove(key, l_mid));
    check_lookup_before(key ^ (64'd1 << (KeyWidth - l_mid)));
    check_result("FIND above the key width", model.find(key, KeyWidth + 1), make_result(
                 REF_NONE, 1'b0, 0, 0));
    plain_before = plain;
    check_result("DELETE /0", model.remove(key, 0), plain_remove(key, 0));
    check_lookup_before(~key);
    check_lookup(~key);
    check_counts();
    check_sweep();
    model.clear();
    plain_empty();
    plain_before = plain;
    check_counts();
    check_lookup(key);
    check_lookup_before(key);
  endtask

  // Fill one table from empty with random routes of one length
  task automatic fill_phase(string name, int unsigned length, int unsigned entries);
    int unsigned added, first_full, inserts;
    $display("[%0t] phase fill %s: /%0d routes", $time, name, length);
    start_over();
    inserts = (entries < 64) ? 4 * entries : entries + entries / 4;
    insert_many(length, inserts, added, first_full);
    check_counts();
    $display("fill %s: first FULL at %0d of %0d entries (%0d%%), %0d added", name, first_full - 1,
             entries, 100 * (first_full - 1) / entries, added);
    checks++;
    if (first_full == 0) begin
      fail($sformatf("fill %s: no FULL after %0d inserts", name, inserts));
    end
    start_over();
  endtask

  // Lookup rate of the model on a large route set
  task automatic speed_phase(int unsigned count, int unsigned routes);
    int unsigned hits;
    $display("[%0t] phase speed: %0d lookups", $time, count);
    start_over();
    for (int unsigned i = 0; i < routes; i++) begin
      ref_key_t key;
      int unsigned length;
      random_operands(key, length);
      void'(model.insert(key, length, i));
      void'(plain_insert(key, length, i));
    end
    hits = 0;
    for (int unsigned i = 0; i < count; i++) begin
      ref_answer_t answer;
      answer = model.lookup(near_key());
      hits += answer.hit;
    end
    $display("%0d lookups on %0d routes, %0d hits", count, model.stored_count(), hits);
    for (int unsigned i = 0; i < 2000; i++) begin
      check_lookup(near_key());
    end
    start_over();
  endtask

  initial begin
    string failure;
    if (!$value$plusargs("commands=%d", num_commands)) begin
      num_commands = 6000;
    end
    if (!$value$plusargs("lookups=%d", num_lookups)) begin
      num_lookups = 200000;
    end
    if (!$value$plusargs("routes=%d", num_routes)) begin
      num_routes = 2000;
    end
    $display("Model self-check: %0d-bit keys, %0d levels, %0d direct, %0d segments, %0d commands",
             KeyWidth, Levels, DirectLevels, Segments, num_commands);
    errors = 0;
    checks = 0;
    commands = 0;
    fulls = 0;
    lookups = 0;
    model = new();
    check_reset_ranges();
    check_counts();

    directed_phase();
    range_phase();
    if (KeyWidth == 12) begin
      formal_full_phase();
    end

    // Random sets, growing then shrinking
    start_over();
    random_phase("grow", num_commands / 2, 60, 15);
    random_phase("churn", num_commands / 4, 40, 40);
    random_phase("shrink", num_commands / 4, 15, 60);

    // Random sets on moved ranges
    start_over();
    begin
      int unsigned first, count;
      first = model.range_first(Levels - 2);
      count = (first + 2 <= Segments) ? 2 : 1;
      check_value("range freed", model.range_write(Levels - 2, 0, 0), 1);
      check_value("range freed", model.range_write(Levels - 1, 0, 0), 1);
      check_value("range moved", model.range_write(Levels - 1, first, count), 1);
      $display("level %0d on segments %0d to %0d, level %0d on none", Levels - 1, first,
               first + count - 1, Levels - 2);
    end
    random_phase("moved ranges", num_commands / 4, 50, 25);

    fill_phase("route table", (DirectLevels > 0) ? 16 : 4, 2 * RouteBuckets * RouteWays);
    if (KeyWidth != 12) begin
      fill_phase("one segment", KeyWidth, 2 * SegmentBuckets * SegmentWays);
    end
    speed_phase(num_lookups, num_routes);

    $display("%0d commands, %0d lookups, %0d refused as full, %0d checks, %0d errors", commands,
             lookups, fulls, checks, errors);
    failure = $sformatf("%0d errors", errors);
    finish_test(errors == 0 && commands >= num_commands && fulls > 0, failure);
  end

endmodule

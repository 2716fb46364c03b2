// Update core test cases

localparam weight_t HeavyWeight = 60000;

typedef enum int {
  PathHit,
  PathBypass,
  PathVictim
} path_e;

tuple_t heavy;
tuple_t key_table[$];
real zipf_cdf[$];

// Heavy counters in bank 0 of every row but row 0. A tuple that takes the
// other rows from here has its row 0 counter as the minimum, so its estimate
// shows the value that the core read for row 0.
task automatic setup_heavy();
  int unsigned seq;
  for (int unsigned r = 1; r < NumRows; r++) begin
    avoid_banks[r][0] = 1'b1;
  end
  heavy = fresh_tuple();
  for (int unsigned r = 1; r < NumRows; r++) begin
    heavy[r] = make_index(0, BankWords - 1);
  end
  send1(heavy, HeavyWeight, seq);
  expect_value(seq, counter_t'(HeavyWeight));
  idle_cycles(12);
endtask

function automatic tuple_t heavy_with(index_t row0);
  tuple_t tuple;
  tuple    = heavy;
  tuple[0] = row0;
  return tuple;
endfunction

function automatic tuple_t fresh_with(index_t row0);
  tuple_t tuple;
  tuple    = fresh_tuple();
  tuple[0] = row0;
  return tuple;
endfunction

// Fill the row 0 set of a bank with dirty lines, oldest first. Each line is
// allocated and then hit, so it moves to the most recently used position.
// Returns the least recently used line.
task automatic fill_set(input int unsigned bank, input int first_word, output index_t lru);
  index_t      word_index;
  int unsigned seq;
  for (int unsigned k = 0; k < CacheWays; k++) begin
    if (k == 0 && first_word >= 0) begin
      word_index = make_index(bank, first_word);
    end else begin
      word_index = fresh_index(0, bank);
    end
    if (k == 0) begin
      lru = word_index;
    end
    send1(fresh_with(word_index), weight_t'(10 + k), seq);
    idle_cycles(8);
    send1(fresh_with(word_index), weight_t'(20 + k), seq);
    idle_cycles(8);
  end
endtask

// Filler between two dependent updates: an idle cycle or an unrelated update
task automatic filler(input bit busy);
  int unsigned seq;
  if (busy) begin
    send1(fresh_tuple(), weight_t'($urandom_range(1, 9)), seq);
  end else begin
    idle_cycles(1);
  end
endtask

function automatic int unsigned test_bank(int unsigned variant);
  return (BanksPerRow > 1) ? 1 + variant % (BanksPerRow - 1) : 0;
endfunction

// One dependence of Y on X at a distance of d issue cycles through one path
task automatic dependence_case(input path_e path, input int unsigned distance, input bit busy,
                               input int unsigned bank);
  index_t      shared;
  index_t      lru;
  tuple_t      x;
  tuple_t      y;
  int unsigned seq;

  avoid_banks[0] = '0;
  avoid_banks[0][bank] = 1'b1;
  shared = fresh_index(0, bank);
  case (path)
    PathHit: begin
      send1(fresh_with(shared), 3, seq);
      idle_cycles(12);
    end
    PathVictim: begin
      fill_set(bank, -1, lru);
      shared = lru;
    end
    default: begin
      // Allocate the least recently used way one cycle ahead so that X bypasses
    end
  endcase
  if (path == PathBypass) begin
    send1(fresh_with(fresh_index(0, bank)), 2, seq);
  end

  // X writes the shared row 0 counter, or evicts it as a dirty victim
  x = fresh_with((path == PathVictim) ? fresh_index(0, bank) : shared);
  y = heavy_with(shared);
  if (distance == 0) begin
    send2(x, 5, y, 7, seq);
  end else begin
    send1(x, 5, seq);
    repeat (distance - 1) filler(busy);
    send1(y, 7, seq);
  end
  idle_cycles(12);
  avoid_banks[0] = '0;
endtask

task automatic test_dependences();
  int unsigned variant;
  path_e       path;
  setup_heavy();
  variant = 0;
  for (int p = 0; p < 3; p++) begin
    path = path_e'(p);
    for (int unsigned distance = 0; distance <= 5; distance++) begin
      for (int busy = 0; busy < 2; busy++) begin
        if (distance == 0 && (NumLanes < 2 || busy != 0)) begin
          continue;
        end
        note($sformatf(
             "dependence through %s at distance %0d%s",
             path.name(),
             distance,
             busy ? " with fillers" : ""
             ));
        dependence_case(path, distance, busy[0], test_bank(variant));
        variant++;
      end
    end
  end
endtask

// The two counters of one pair word: one written to the macro while the
// other is read in the same cycle
task automatic test_pair_word();
  int unsigned variant;
  int unsigned bank;
  int unsigned pair;
  int unsigned write_word;
  int unsigned read_word;
  index_t      lru;
  int unsigned seq;

  setup_heavy();

  // Keep fresh row 0 words in the upper half, clear of the pairs under test
  for (int unsigned b = 0; b < BanksPerRow; b++) begin
    next_word[0][b] = BankWords / 2;
  end
  variant = 0;
  for (int kind = 0; kind < 2; kind++) begin
    for (int order = 0; order < 2; order++) begin
      for (int unsigned distance = 3; distance <= 5; distance++) begin
        bank       = test_bank(variant);
        pair       = (3 + 4 * (variant / (BanksPerRow > 1 ? BanksPerRow - 1 : 1))) % PairWords;
        write_word = 2 * pair + order;
        read_word  = 2 * pair + 1 - order;
        note($sformatf(
             "pair word %0d of bank %0d: %s write of word %0d, read of word %0d at distance %0d",
             pair,
             bank,
             kind ? "victim" : "bypass",
             write_word,
             read_word,
             distance
             ));
        avoid_banks[0] = '0;
        avoid_banks[0][bank] = 1'b1;

        // Leave a count in the macro at the word that will be read
        send1(fresh_with(make_index(bank, read_word)), weight_t'(9 + variant), seq);
        idle_cycles(8);
        if (kind == 0) begin
          fill_set(bank, -1, lru);
          send1(fresh_with(fresh_index(0, bank)), 2, seq);
          send1(fresh_with(make_index(bank, write_word)), 5, seq);
        end else begin
          fill_set(bank, int'(write_word), lru);
          send1(fresh_with(fresh_index(0, bank)), 5, seq);
        end
        repeat (distance - 1) filler(1'b0);
        send1(heavy_with(make_index(bank, read_word)), 4, seq);
        idle_cycles(12);
        variant++;
      end
    end
  end
  avoid_banks[0] = '0;
endtask

// An allocation evicts X while a younger update on X waits in the match stage
task automatic test_stale_tag();
  int unsigned variant;
  int unsigned bank;
  index_t      lru;
  tuple_t      evictor;
  int unsigned seq;

  setup_heavy();
  variant = 0;
  for (int unsigned distance = 0; distance <= 3; distance++) begin
    for (int second = 0; second < 2; second++) begin
      if (distance == 0 && NumLanes < 2) begin
        continue;
      end
      bank = test_bank(variant);
      note($sformatf(
           "stale tag in bank %0d: reader at distance %0d%s",
           bank,
           distance,
           second ? ", second reader behind it" : ""
           ));
      avoid_banks[0] = '0;
      avoid_banks[0][bank] = 1'b1;
      fill_set(bank, -1, lru);
      evictor = fresh_with(fresh_index(0, bank));
      if (distance == 0) begin
        send2(evictor, 6, heavy_with(lru), 3, seq);
      end else begin
        send1(evictor, 6, seq);
        repeat (distance - 1) filler(1'b0);
        send1(heavy_with(lru), 3, seq);
      end
      if (second) begin
        send1(heavy_with(lru), 2, seq);
        send1(fresh_with(fresh_index(0, bank)), 1, seq);
        send1(heavy_with(lru), 1, seq);
      end
      idle_cycles(12);
      variant++;
    end
  end
  avoid_banks[0] = '0;
endtask

// Fold estimates use the prefix of the group, counters the group total
task automatic test_fold_prefix();
  tuple_t      key;
  int unsigned seq;
  counter_t    base;
  counter_t    prefix;

  // Target crosses 6 from 5 with weight 3, the next member adds 4
  for (int spacing = 0; spacing <= 2; spacing++) begin
    note($sformatf("fold of weight 4 onto a target of weight 3, member %0d cycles behind", spacing
         ));
    key = fresh_tuple();
    send1(key, 5, seq);
    expect_value(seq, 5);
    idle_cycles(12);
    if (spacing == 0) begin
      send2(key, 3, key, 4, seq);
      expect_value(seq, 8);
      expect_value(seq + 1, 12);
    end else begin
      send1(key, 3, seq);
      expect_value(seq, 8);
      repeat (spacing - 1) idle_cycles(1);
      send1(key, 4, seq);
      expect_value(seq, 12);
    end
    idle_cycles(12);
  end

  // Whole group of six with distinct weights
  for (int round = 0; round < 4; round++) begin
    note($sformatf("fold group of six, round %0d", round));
    key  = fresh_tuple();
    base = counter_t'(100 * (round + 1));
    send1(key, weight_t'(base), seq);
    expect_value(seq, base);
    idle_cycles(12);
    prefix = base;
    for (int k = 0; k < 6; k += 2) begin
      send2(key, weight_t'(k + 1), key, weight_t'(k + 2), seq);
      prefix += counter_t'(k + 1);
      expect_value(seq, prefix);
      prefix += counter_t'(k + 2);
      expect_value(seq + 1, prefix);
    end

    // Next group right behind, then a partial dependence on the group
    for (int k = 0; k < 4; k++) begin
      send1(key, 1, seq);
      prefix += 1;
      expect_value(seq, prefix);
    end
    send1(partial_of(key), 2, seq);
    idle_cycles(12);
  end
endtask

function automatic tuple_t partial_of(tuple_t key);
  tuple_t tuple;
  tuple    = fresh_tuple();
  tuple[0] = key[0];
  return tuple;
endfunction

// Largest fold groups at the largest weight
task automatic test_fold_max_weight();
  tuple_t      key;
  int unsigned seq;
  counter_t    total;

  for (int round = 0; round < 6; round++) begin
    note($sformatf("fold groups at weight %0d, round %0d", MaxWeight, round));
    key   = fresh_tuple();
    total = 0;
    for (int k = 0; k < 12; k++) begin
      if (NumLanes > 1) begin
        send2(key, MaxWeight, key, MaxWeight, seq);
        total += MaxWeight;
        expect_value(seq, total);
        total += MaxWeight;
        expect_value(seq + 1, total);
      end else begin
        send1(key, MaxWeight, seq);
        total += MaxWeight;
        expect_value(seq, total);
      end
      if (round % 2 == 1 && k % 3 == 2) begin
        idle_cycles(round / 2);
      end
    end
    idle_cycles(12);
  end
endtask

// Saturation reached by a long run of the largest weight, then in fold groups
task automatic test_saturation();
  tuple_t          key;
  tuple_t          other;
  int unsigned     seq;
  int unsigned     run;
  longint unsigned total;
  int unsigned     issued;

  if (!$value$plusargs("sat_updates=%d", run)) begin
    run = 65540;
  end
  key = fresh_tuple();
  other = fresh_tuple();
  other[0] = key[0];
  note($sformatf("%0d updates of weight %0d on one key", run, MaxWeight));
  send1(key, 1000, seq);
  total = 1000;
  expect_value(seq, 1000);
  issued = 1;
  while (issued < run) begin
    if (NumLanes > 1) begin
      send2(key, MaxWeight, key, MaxWeight, seq);
      total += MaxWeight;
      expect_value(seq, sat_add(0, total));
      total += MaxWeight;
      expect_value(seq + 1, sat_add(0, total));
      issued += 2;
    end else begin
      send1(key, MaxWeight, seq);
      total += MaxWeight;
      expect_value(seq, sat_add(0, total));
      issued++;
    end
  end
  note($sformatf("key total %0d, saturated %0d", total, total > 64'(CounterMax)));

  // Saturated counters stay put, also when shared with another key
  for (int k = 0; k < 8; k++) begin
    send2(key, MaxWeight, other, 1, seq);
    expect_value(seq, CounterMax);
  end
  idle_cycles(12);
endtask

// An allocating update whose row does not change evicts a dirty line
task automatic test_alloc_nochange();
  int unsigned bank;
  index_t      target;
  index_t      lru;
  int unsigned seq;

  setup_heavy();
  for (int variant = 0; variant < 4; variant++) begin
    bank = test_bank(variant);
    note($sformatf("allocation without change in bank %0d", bank));
    avoid_banks[0] = '0;
    avoid_banks[0][bank] = 1'b1;

    // Put a count of 1000 into the macro at the target word
    target = fresh_index(0, bank);
    send1(fresh_with(target), 1000, seq);
    idle_cycles(8);
    fill_set(bank, -1, lru);

    // Miss on the target, allocate over the dirty least recently used line
    send1(fresh_with(target), 1, seq);
    expect_value(seq, 1);
    if (variant % 2 == 1) begin
      send1(heavy_with(lru), 1, seq);
      expect_value(seq, 21);
    end
    idle_cycles(12);

    // The way must hold the target count, the macro the victim count
    send1(heavy_with(target), 5, seq);
    expect_value(seq, 1005);
    send1(heavy_with(lru), 5, seq);
    expect_value(seq, (variant % 2 == 1) ? 26 : 25);
    idle_cycles(12);
  end
  avoid_banks[0] = '0;
endtask

// Markers with updates in flight on both copies
task automatic test_copy_flip();
  tuple_t      key;
  tuple_t      other;
  int unsigned seq;
  counter_t    epoch_total;

  // Marker between an update's read and its write
  for (int gap = 0; gap < 3; gap++) begin
    wait_quiet();
    note($sformatf("marker %0d cycles behind an update of the same key", gap));
    key = fresh_tuple();
    send1(key, 2, seq);
    expect_value(seq, 2);
    send1(key, 3, seq);
    expect_value(seq, 5);
    repeat (gap) idle_cycles(1);
    send_marker();
    send2(key, 4, key, 5, seq);
    expect_value(seq, 4);
    expect_value(seq + 1, 9);
    idle_cycles(gap);
    send1(key, 1, seq);
    expect_value(seq, 10);
  end

  // One key across four epochs, its line cached in each
  key   = fresh_tuple();
  other = fresh_tuple();
  for (int epoch = 0; epoch < 4; epoch++) begin
    note($sformatf("one key in epoch %0d of 4", epoch));
    epoch_total = 0;
    for (int k = 0; k < 6; k++) begin
      send1(key, weight_t'(epoch + 1), seq);
      epoch_total += counter_t'(epoch + 1);
      expect_value(seq, epoch_total);
      if (k % 2 == 0) begin
        send1(other, 1, seq);
      end
      idle_cycles($urandom_range(0, 6));
    end
    send_marker();
  end

  // Random traffic over few keys with frequent markers
  note("few keys with markers in random traffic");
  setup_zipf(24, 1.1);
  random_traffic(600, 1, RowCounters, 6, 10);
endtask

// No credit returns for a while
task automatic test_credit_starve();
  longint unsigned results_before;
  int unsigned     seq;

  for (int round = 0; round < 3; round++) begin
    wait_quiet();
    idle_cycles(16);
    note($sformatf("credits held, round %0d", round));
    credit_hold    = 1'b1;
    results_before = results_total;
    fork
      begin
        for (int k = 0; k < 40 + 20 * round; k++) begin
          if (NumLanes > 1 && k % 2 == 0) begin
            send2(fresh_tuple(), 1, fresh_tuple(), 2, seq);
          end else begin
            send1(fresh_tuple(), 3, seq);
          end
        end
      end
      begin
        idle_cycles(300);
      end
    join_any
    idle_cycles(300);
    if (results_total - results_before != ReportFifoDepth) begin
      fail($sformatf(
           "%0d results without credit returns, expected %0d",
           results_total - results_before,
           ReportFifoDepth
           ));
    end
    credit_hold = 1'b0;
    wait fork;
    note("credits released");
  end

  // Short holds in random traffic
  setup_keys(200, 256);
  fork
    random_traffic(1500, 2, 256, 2, 5);
    credit_chaos(1000000, 1'b1);
  join_any
  disable fork;
  credit_hold = 1'b0;
endtask

// Reset in the middle of traffic, then normal traffic from zero
task automatic test_reset_mid();
  int unsigned wait_cycles;
  setup_keys(64, 512);
  for (int round = 0; round < 6; round++) begin
    wait_cycles = $urandom_range(40, 900);
    case (round)
      4: note("reset while the flush of a marker runs");
      5: note("reset in the middle of a drain");
      default: note($sformatf("reset after %0d cycles of traffic, round %0d", wait_cycles, round));
    endcase
    fork
      // Drive from this thread alone, with the marker of round 4 in front
      begin
        if (round == 4) begin
          send_marker();
        end
        random_traffic(100000, 2, 512, 4, 10);
      end
      begin
        case (round)
          4: begin
            // Take the reset between the marker commit and flush_done
            wait (markers_at_commit != 0);
          end
          5: begin
            wait (drain_running);
            idle_cycles($urandom_range(0, 2 * NumRows * BankGroups * PairWords));
          end
          default: idle_cycles(wait_cycles);
        endcase
      end
    join_any
    disable fork;
    if (round == 2) begin
      // Reset again while the clear runs
      apply_reset($urandom_range(1, 4), 1'b1);
      idle_cycles($urandom_range(2, 40));
    end
    apply_reset($urandom_range(1, 4), round % 2);
    random_traffic(400, 2, 512, 3, 10);
    wait_quiet();
  end
endtask

// Keys and their tuples
task automatic setup_keys(input int unsigned keys, input int unsigned space);
  key_table.delete();
  for (int unsigned k = 0; k < keys; k++) begin
    key_table.push_back(random_tuple(space));
  end
endtask

task automatic setup_zipf(input int unsigned keys, input real skew);
  real total;
  real running;
  setup_keys(keys, RowCounters);
  zipf_cdf.delete();
  total = 0.0;
  for (int unsigned k = 1; k <= keys; k++) begin
    total += 1.0 / (real'(k) ** skew);
  end
  running = 0.0;
  for (int unsigned k = 1; k <= keys; k++) begin
    running += 1.0 / (real'(k) ** skew);
    zipf_cdf.push_back(running / total);
  end
endtask

function automatic int unsigned zipf_pick();
  real         draw;
  int unsigned low;
  int unsigned high;
  int unsigned middle;
  draw = real'($urandom) / 4294967296.0;
  low  = 0;
  high = zipf_cdf.size() - 1;
  while (low < high) begin
    middle = (low + high) / 2;
    if (zipf_cdf[middle] < draw) begin
      low = middle + 1;
    end else begin
      high = middle;
    end
  end
  return low;
endfunction

// Source 0: uniform over a small index space, 1: Zipf over the key table,
// 2: uniform over the key table
function automatic tuple_t pick_tuple(int unsigned source, int unsigned space);
  case (source)
    0: return random_tuple(space);
    1: return key_table[zipf_pick()];
    default: return key_table[$urandom_range(key_table.size()-1)];
  endcase
endfunction

task automatic random_traffic(input int unsigned updates, input int unsigned source,
                              input int unsigned space, input int unsigned marker_per_mille,
                              input int unsigned gap_percent);
  hash_beat_t  beat_in;
  int unsigned sent;
  int unsigned lanes;
  sent = 0;
  while (sent < updates) begin
    if ($urandom_range(999) < marker_per_mille) begin
      send_marker();
      continue;
    end
    if ($urandom_range(99) < gap_percent) begin
      idle_cycles($urandom_range(1, 3));
      continue;
    end
    beat_in = '0;
    lanes   = (NumLanes > 1) ? $urandom_range(1, (1 << NumLanes) - 1) : 1;
    if (NumLanes > 1 && $urandom_range(99) < 60) begin
      lanes = (1 << NumLanes) - 1;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (lanes[l]) begin
        beat_in.valid[l]  = 1'b1;
        beat_in.tuple[l]  = pick_tuple(source, space);
        beat_in.weight[l] = random_weight();
        sent++;
      end
    end

    // Sometimes repeat the same tuple in both lanes
    if (NumLanes > 1 && beat_in.valid == '1 && $urandom_range(99) < 10) begin
      for (int l = 1; l < NumLanes; l++) begin
        beat_in.tuple[l] = beat_in.tuple[0];
      end
    end
    drive(beat_in);
  end
endtask

// Credit delays and holds that change every few hundred cycles
task automatic credit_chaos(input int unsigned cycles, input bit holds);
  int unsigned spent;
  int unsigned span;
  spent = 0;
  while (spent < cycles) begin
    span = $urandom_range(100, 600);
    case ($urandom_range(
        3
    ))
      0: begin
        credit_min_delay = 0;
        credit_max_delay = 1;
      end
      1: begin
        credit_min_delay = 0;
        credit_max_delay = 12;
      end
      2: begin
        credit_min_delay = 8;
        credit_max_delay = 40;
      end
      default: begin
        if (holds) begin
          credit_hold = 1'b1;
          span        = $urandom_range(20, 150);
        end
      end
    endcase
    drain_gap_percent = $urandom_range(1) ? 0 : $urandom_range(60);
    idle_cycles(span);
    credit_hold = 1'b0;
    spent += span;
  end
endtask

// One key every cycle on every lane, and identical tuples in both slots
task automatic test_same_tuple();
  tuple_t          key;
  int unsigned     seq;
  int unsigned     first_seq;
  int unsigned     count;
  counter_t        total;
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  longint unsigned span;

  credit_min_delay = 0;
  credit_max_delay = 1;

  // Identical tuples in both slots
  note("identical tuples in both slots");
  key = fresh_tuple();
  for (int k = 0; k < 64; k++) begin
    if (k % 4 != 3) begin
      key = fresh_tuple();
    end
    send2(key, weight_t'(k + 1), key, weight_t'(2 * k + 1), seq);
    if (k % 5 == 4) begin
      idle_cycles(k % 3);
    end
  end
  wait_quiet();
  idle_cycles(8);

  // One key at full rate
  for (int round = 0; round < 2; round++) begin
    key       = fresh_tuple();
    count     = 600 * NumLanes;
    total     = 0;
    first_seq = seq_next;
    note($sformatf("one key, %0d updates at %0d per cycle", count, NumLanes));
    for (int k = 0; k < count / NumLanes; k++) begin
      if (NumLanes > 1) begin
        send2(key, weight_t'(round + 1), key, weight_t'(round + 1), seq);
        total += counter_t'(2 * (round + 1));
        expect_value(seq + 1, total);
      end else begin
        send1(key, weight_t'(round + 1), seq);
        total += counter_t'(round + 1);
        expect_value(seq, total);
      end
    end
    wait_quiet();
    first_cycle = records[first_seq%RecordDepth].result_cycle;
    last_cycle  = records[(first_seq+count-1)%RecordDepth].result_cycle;
    span        = last_cycle - first_cycle + 1;
    note($sformatf(
         "%0d updates over %0d result cycles, %0.3f per cycle",
         count,
         span,
         real'(count) / real'(span)
         ));
    if (span != count / NumLanes) begin
      fail($sformatf(
           "one key at full rate took %0d cycles for %0d updates, expected %0d",
           span,
           count,
           count / NumLanes
           ));
    end
    idle_cycles(8);
  end
endtask

// Counterexample replay: lines "cycle N", "upd LANE IDX0 IDX1 WEIGHT", "marker"
task automatic test_case_file();
  string           path;
  string           line;
  string           word;
  int              fd;
  int              line_number;
  int              current;
  int              last;
  int              lane;
  int              index0;
  int              index1;
  int              weight;
  int              fields;
  hash_beat_t      beats       [int];
  longint unsigned start_cycle;
  int unsigned     delayed;

  if (!$value$plusargs("case=%s", path)) begin
    fail("+case=FILE missing");
    return;
  end
  if (NumRows != 2) begin
    fail($sformatf("case file %s needs a build with two rows", path));
    return;
  end
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open case file %s", path));
    return;
  end
  line_number = 0;
  current     = -1;
  last        = -1;
  while ($fgets(
      line, fd
  )) begin
    line_number++;
    if ($sscanf(line, "%s", word) != 1 || word.substr(0, 0) == "#") begin
      continue;
    end
    if (word == "cycle") begin
      fields = $sscanf(line, "cycle %d", current);
      if (fields != 1 || current < last) begin
        fail($sformatf("%s:%0d: bad cycle line", path, line_number));
      end
      last = current;
    end else if (word == "upd") begin
      fields = $sscanf(line, "upd %d %d %d %d", lane, index0, index1, weight);
      if (fields != 4 || current < 0 || lane < 0 || lane >= NumLanes || index0 < 0 ||
            index0 >= RowCounters || index1 < 0 || index1 >= RowCounters || weight < 0 ||
            weight > MaxWeight) begin
        fail($sformatf("%s:%0d: bad update line", path, line_number));
        continue;
      end
      if (!beats.exists(current)) begin
        beats[current] = '0;
      end
      beats[current].valid[lane]    = 1'b1;
      beats[current].tuple[lane][0] = index_t'(index0);
      beats[current].tuple[lane][1] = index_t'(index1);
      beats[current].weight[lane]   = weight_t'(weight);
    end else if (word == "marker") begin
      if (current < 0) begin
        fail($sformatf("%s:%0d: marker before the first cycle line", path, line_number));
        continue;
      end
      if (!beats.exists(current)) begin
        beats[current] = '0;
      end
      beats[current].marker = 1'b1;
    end else begin
      fail($sformatf("%s:%0d: unparsed line: %s", path, line_number, line));
    end
  end
  $fclose(fd);

  // Replay cycle by cycle
  note($sformatf("replaying %s, %0d cycles", path, last + 1));
  delayed = 0;
  for (int c = 0; c <= last; c++) begin
    if (beats.exists(c)) begin
      if (beats[c].marker && beats[c].valid != '0) begin
        fail($sformatf("%s: cycle %0d holds a marker and updates", path, c));
        beats[c].valid = '0;
      end
      start_cycle = cycle;
      drive(beats[c]);
      delayed += int'(cycle - start_cycle) - 1;
    end else begin
      idle_cycles(1);
    end
  end
  if (delayed != 0) begin
    note($sformatf("input held for %0d cycles by the queue or the drain", delayed));
  end
endtask

task automatic run_test(input string name);
  case (name)
    "same_tuple":      test_same_tuple();
    "dependences":     test_dependences();
    "pair_word":       test_pair_word();
    "stale_tag":       test_stale_tag();
    "fold_prefix":     test_fold_prefix();
    "fold_max_weight": test_fold_max_weight();
    "saturation":      test_saturation();
    "alloc_nochange":  test_alloc_nochange();
    "copy_flip":       test_copy_flip();
    "credit_starve":   test_credit_starve();
    "reset_mid":       test_reset_mid();
    "case_file":       test_case_file();
    "random_uniform": begin
      note("uniform tuples over 64 indices per row");
      fork
        random_traffic(6000, 0, (RowCounters < 64) ? RowCounters : 64, 2, 10);
        credit_chaos(1000000, 1'b0);
      join_any
      disable fork;
    end
    "random_zipf": begin
      note("Zipf 1.1 over 1000 keys");
      setup_zipf(1000, 1.1);
      fork
        random_traffic(8000, 1, RowCounters, 1, 5);
        credit_chaos(1000000, 1'b0);
      join_any
      disable fork;
    end
    "random_mix": begin
      note("mixed random traffic");
      setup_zipf(300, 1.1);
      fork
        begin
          random_traffic(2000, 0, (RowCounters < 32) ? RowCounters : 32, 3, 10);
          random_traffic(2000, 1, RowCounters, 3, 5);
          random_traffic(2000, 0, RowCounters, 3, 20);
        end
        credit_chaos(1000000, 1'b1);
      join_any
      disable fork;
      credit_hold = 1'b0;
    end
    default:           fail($sformatf("unknown test %s", name));
  endcase
endtask

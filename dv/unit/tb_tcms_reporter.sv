// Reporter testbench

module tb_tcms_reporter;
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned CoreLatency = 5;
  localparam int unsigned ProgressCycles = 5000;
  localparam int unsigned MaxCycles = 2000000;
  localparam int unsigned DrainCycles = 5000;
  localparam int unsigned ReportKeyWidth = 128;

  typedef logic [SlotWidth:0] event_count_t;

  `include "tb_tcms_common.svh"

  result_t            result;
  key_t               key_head      [2];
  logic         [1:0] key_valid;
  logic         [1:0] key_pop;
  epoch_cfg_t         epoch_cfg;
  logic               cfg_load;
  epoch_t             epoch;
  event_count_t       credit_return;
  logic               marker_seen;
  logic               tvalid;
  logic               tready;
  report_t            tdata;
  event_count_t       report_event;
  event_count_t       evict_event;
  logic               busy;

  tcms_reporter u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .result_i       (result),
      .key_head_i     (key_head),
      .key_valid_i    (key_valid),
      .key_pop_o      (key_pop),
      .epoch_cfg_i    (epoch_cfg),
      .cfg_load_i     (cfg_load),
      .epoch_i        (epoch),
      .credit_return_o(credit_return),
      .marker_seen_o  (marker_seen),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .report_event_o (report_event),
      .evict_event_o  (evict_event),
      .busy_o         (busy)
  );

  tcms_tb_watchdog #(.Cycles(MaxCycles)) u_watchdog (.clk_i(clk));

  // Core model: results appear a fixed number of cycles after issue
  result_t     core_stage           [CoreLatency];
  key_t        key_fifo             [          $];
  int unsigned popped_expect;
  int unsigned credits;

  // Sequential reference of the filter
  key_t        filter_model         [          $];
  counter_t    model_threshold;
  epoch_t      model_epoch;
  report_t     expect_q             [          $];
  int unsigned expect_reports;
  int unsigned expect_evicts;

  // Marker and configuration state, applied at the next cycle boundary
  logic        marker_in_flight;
  logic        stage_pending;
  counter_t    stage_threshold;
  logic        load_pending;
  int unsigned updates_since_marker;

  // Stimulus settings of the running phase
  key_t        key_set              [          $];
  int unsigned issue_pct;
  int unsigned marker_pct;
  int unsigned ready_pct;
  int unsigned stall_pct;
  int unsigned stall_left;
  string       threshold_mode;

  // Totals
  int unsigned cycles;
  int unsigned updates;
  int unsigned pair_repeats;
  int unsigned markers_issued;
  int unsigned markers_seen;
  int unsigned loads;
  int unsigned transfers;
  int unsigned seen_reports;
  int unsigned seen_evicts;
  int unsigned credit_starved;
  int unsigned total_reports;
  int unsigned total_evicts;

  function automatic key_t random_key();
    return key_t'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  // Build the key set of a phase
  task automatic make_key_set(int unsigned count);
    key_set.delete();
    for (int unsigned i = 0; i < count; i++) begin
      key_set.push_back(random_key());
    end
  endtask

  function automatic counter_t pick_threshold();
    int unsigned choice;
    if (threshold_mode == "zero") begin
      return '0;
    end
    if (threshold_mode == "low") begin
      return counter_t'($urandom_range(8, 1));
    end
    choice = $urandom_range(9);
    case (choice)
      0: return '0;
      1: return counter_t'(1);
      2: return CounterMax;
      3: return CounterMax - counter_t'($urandom_range(4));
      default: return counter_t'($urandom_range(40, 2));
    endcase
  endfunction

  // Estimates gather around the threshold in force
  function automatic counter_t pick_estimate();
    int unsigned choice;
    counter_t    low;
    choice = $urandom_range(99);
    if (model_threshold == '0) begin
      return (choice < 10) ? CounterMax : counter_t'($urandom_range(50));
    end
    if (choice < 40) begin
      return (model_threshold > CounterMax - 4) ? CounterMax :
          model_threshold + counter_t'($urandom_range(3));
    end
    if (choice < 60) begin
      low = counter_t'($urandom_range(3)) + 1;
      return (model_threshold > low) ? model_threshold - low : '0;
    end
    if (choice < 75) begin
      return model_threshold;
    end
    if (choice < 85) begin
      return CounterMax;
    end
    return counter_t'($urandom);
  endfunction

  // Apply one update to the reference filter
  task automatic model_update(key_t key, counter_t estimate);
    report_t expected;
    logic    found;
    updates++;
    updates_since_marker++;
    if (model_threshold == '0 || estimate < model_threshold) begin
      return;
    end
    found = 1'b0;
    foreach (filter_model[i]) begin
      if (filter_model[i] == key) begin
        found = 1'b1;
      end
    end
    if (found) begin
      return;
    end
    expected          = '0;
    expected.epoch    = model_epoch;
    expected.estimate = estimate;
    expected.key      = ReportKeyWidth'(key);
    expect_q.push_back(expected);
    expect_reports++;
    if (filter_model.size() == FilterEntries) begin
      void'(filter_model.pop_front());
      expect_evicts++;
    end
    filter_model.push_back(key);
  endtask

  task automatic model_marker(counter_t threshold);
    filter_model.delete();
    model_epoch++;
    model_threshold = threshold;
    updates_since_marker = 0;
  endtask

  function automatic int unsigned count_valid(logic [NumSlots-1:0] valid);
    int unsigned count;
    count = 0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      count += int'(valid[slot]);
    end
    return count;
  endfunction

  function automatic logic pipeline_empty();
    foreach (core_stage[i]) begin
      if (core_stage[i].marker || core_stage[i].valid != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Compare one report transfer with the oldest expected report
  task automatic check_transfer();
    report_t expected;
    transfers++;
    if (expect_q.size() == 0) begin
      $error("cycle %0d: unexpected report key %h estimate %0d epoch %0d", cycles, tdata.key,
             tdata.estimate, tdata.epoch);
      errors++;
      return;
    end
    expected = expect_q.pop_front();
    if (tdata !== expected) begin
      $error(
          "cycle %0d: report key %h estimate %0d epoch %0d, expected key %h estimate %0d epoch %0d",
          cycles, tdata.key, tdata.estimate, tdata.epoch, expected.key, expected.estimate,
          expected.epoch);
      errors++;
    end
  endtask

  // Random backpressure with occasional long stalls
  function automatic logic pick_ready();
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    if ($urandom_range(999) < stall_pct) begin
      stall_left = $urandom_range(200, 20);
      return 1'b0;
    end
    return $urandom_range(99) < ready_pct;
  endfunction

  // Run one cycle: take the outcome of the last one, then drive the next
  task automatic step(result_t issue, key_t issue_key[NumSlots]);
    int unsigned popped;
    @(negedge clk);
    cycles++;

    // Check the key pops of the result driven last cycle
    popped = int'(key_pop[0]) + int'(key_pop[1]);
    if (key_pop[1] && !key_pop[0]) begin
      $error("cycle %0d: key pops %b are not contiguous", cycles, key_pop);
      errors++;
    end
    if (popped != popped_expect) begin
      $error("cycle %0d: %0d keys popped, expected %0d", cycles, popped, popped_expect);
      errors++;
    end
    for (int unsigned i = 0; i < popped && key_fifo.size() > 0; i++) begin
      void'(key_fifo.pop_front());
    end

    // Events of the last cycle
    if (marker_seen) begin
      if (!marker_in_flight) begin
        $error("cycle %0d: marker seen with no marker in flight", cycles);
        errors++;
      end
      marker_in_flight = 1'b0;
      markers_seen++;
    end
    seen_reports += int'(report_event);
    seen_evicts += int'(evict_event);
    if (int'(credit_return) > NumSlots) begin
      $error("cycle %0d: %0d credits returned in one cycle", cycles, credit_return);
      errors++;
    end

    // Advance the core pipeline and push the keys of this issue
    result = core_stage[CoreLatency-1];
    for (int unsigned stage = CoreLatency - 1; stage > 0; stage--) begin
      core_stage[stage] = core_stage[stage-1];
    end
    core_stage[0] = issue;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (issue.valid[slot]) begin
        key_fifo.push_back(issue_key[slot]);
      end
    end
    popped_expect = count_valid(result.valid);
    key_valid = {key_fifo.size() > 1, key_fifo.size() > 0};
    key_head[0] = (key_fifo.size() > 0) ? key_fifo[0] : 'x;
    key_head[1] = (key_fifo.size() > 1) ? key_fifo[1] : 'x;

    // Change the staged set and the epoch as the registers and the epoch
    // manager do, in the cycle of the marker or the immediate load
    if (stage_pending) begin
      epoch_cfg.threshold = stage_threshold;
      stage_pending = 1'b0;
    end
    if (issue.marker) begin
      epoch++;
    end
    cfg_load = load_pending;
    load_pending = 1'b0;

    // Drain reports
    tready = pick_ready();
    if (tvalid && tready) begin
      check_transfer();
    end

    // Take back the returned credits
    credits += int'(credit_return);
    if (credits > ReportFifoDepth) begin
      $error("cycle %0d: %0d credits held, more than %0d", cycles, credits, ReportFifoDepth);
      errors++;
    end

    if (cycles % ProgressCycles == 0) begin
      $display("[%0t] %0d cycles, %0d updates, %0d reports, %0d evictions, %0d markers, %0d errors",
               $time, cycles, updates, transfers, seen_evicts, markers_seen, errors);
    end
  endtask

  function automatic result_t empty_result();
    result_t idle;
    idle          = '0;
    idle.estimate = {NumSlots{counter_t'($urandom)}};
    return idle;
  endfunction

  task automatic idle_cycle();
    key_t no_key[NumSlots];
    foreach (no_key[slot]) begin
      no_key[slot] = random_key();
    end
    step(empty_result(), no_key);
  endtask

  // Issue a marker once the previous one has passed
  task automatic issue_marker(counter_t threshold);
    result_t issue;
    key_t    no_key  [NumSlots];
    while (marker_in_flight) begin
      idle_cycle();
    end
    issue        = empty_result();
    issue.marker = 1'b1;
    foreach (no_key[slot]) begin
      no_key[slot] = random_key();
    end
    stage_pending   = 1'b1;
    stage_threshold = threshold;
    model_marker(threshold);
    marker_in_flight = 1'b1;
    markers_issued++;
    step(issue, no_key);
  endtask

  // Load a threshold at once, as the registers allow only while idle
  task automatic immediate_load(counter_t threshold);
    key_t no_key[NumSlots];
    if (updates_since_marker != 0) begin
      issue_marker(model_threshold);
    end
    while (marker_in_flight || !pipeline_empty() || busy) begin
      idle_cycle();
    end
    foreach (no_key[slot]) begin
      no_key[slot] = random_key();
    end
    stage_pending   = 1'b1;
    stage_threshold = threshold;
    load_pending    = 1'b1;
    model_threshold = threshold;
    loads++;
    step(empty_result(), no_key);
  endtask

  // Issue the given updates in as few cycles as the slots and credits allow
  task automatic issue_updates(key_t keys[$], counter_t estimates[$]);
    int unsigned next;
    next = 0;
    while (next < keys.size()) begin
      result_t     issue;
      key_t        issue_key[NumSlots];
      int unsigned count;
      issue = empty_result();
      foreach (issue_key[slot]) begin
        issue_key[slot] = random_key();
      end
      count = keys.size() - next;
      if (count > NumSlots) begin
        count = NumSlots;
      end
      if (count > credits) begin
        count = credits;
        credit_starved++;
      end
      for (int unsigned slot = 0; slot < count; slot++) begin
        issue.valid[slot]    = 1'b1;
        issue.estimate[slot] = estimates[next];
        issue_key[slot]      = keys[next];
        model_update(keys[next], estimates[next]);
        next++;
      end
      credits -= count;
      step(issue, issue_key);
    end
  endtask

  // One random cycle of the running phase
  task automatic random_cycle();
    result_t     issue;
    key_t        issue_key[NumSlots];
    int unsigned count;
    int unsigned slot;
    if ($urandom_range(999) < marker_pct && !marker_in_flight) begin
      issue_marker(pick_threshold());
      return;
    end
    issue = empty_result();
    foreach (issue_key[i]) begin
      issue_key[i] = random_key();
    end
    count = 0;
    if ($urandom_range(99) < issue_pct) begin
      count = $urandom_range(NumSlots, 1);
    end
    if (count > credits) begin
      count = credits;
      credit_starved++;
    end
    // A single update rides in slot 1 now and then
    slot = (count == 1 && NumSlots > 1 && $urandom_range(9) == 0) ? 1 : 0;
    for (int unsigned i = 0; i < count; i++) begin
      issue.valid[slot]    = 1'b1;
      issue_key[slot]      = key_set[$urandom_range(key_set.size()-1)];
      issue.estimate[slot] = pick_estimate();
      model_update(issue_key[slot], issue.estimate[slot]);
      slot++;
    end
    if (count == 2 && issue_key[0] == issue_key[NumSlots-1]) begin
      pair_repeats++;
    end
    credits -= count;
    step(issue, issue_key);
  endtask

  task automatic phase(string name, int unsigned length, int unsigned keys, string mode,
                       int unsigned issue_rate, int unsigned marker_rate, int unsigned ready_rate,
                       int unsigned stall_rate);
    $display("[%0t] phase %s: %0d cycles, %0d keys, thresholds %s", $time, name, length, keys,
             mode);
    make_key_set(keys);
    threshold_mode = mode;
    issue_pct      = issue_rate;
    marker_pct     = marker_rate;
    ready_pct      = ready_rate;
    stall_pct      = stall_rate;
    immediate_load(pick_threshold());
    for (int unsigned i = 0; i < length; i++) begin
      random_cycle();
    end
  endtask

  // Cases that random traffic reaches only by chance
  task automatic directed();
    key_t     key_a;
    key_t     key_b;
    key_t     key_x;
    key_t     oldest;
    key_t     keys     [$];
    counter_t estimates[$];
    $display("[%0t] phase directed", $time);
    ready_pct = 70;
    stall_pct = 0;
    key_a = random_key();
    key_b = random_key();
    key_x = random_key();
    immediate_load(counter_t'(5));

    // One key twice in one cycle reports once
    issue_updates('{key_a, key_a}, '{counter_t'(5), counter_t'(9)});

    // One key in consecutive cycles meets the bypass
    issue_updates('{key_b}, '{counter_t'(6)});
    issue_updates('{key_b}, '{counter_t'(7)});
    issue_updates('{key_b, key_a}, '{counter_t'(8), counter_t'(4)});
    repeat (3) idle_cycle();
    issue_updates('{key_a}, '{counter_t'(10)});

    // Fill the filter and replace its oldest entries
    keys.delete();
    estimates.delete();
    for (int unsigned i = 0; i < FilterEntries; i++) begin
      keys.push_back(random_key());
      estimates.push_back(counter_t'(5 + i));
    end
    issue_updates(keys, estimates);
    if (filter_model.size() != FilterEntries) begin
      $error("directed: reference filter holds %0d keys after the fill", filter_model.size());
      errors++;
    end

    // A new key evicts the oldest, which then reports again in the same cycle
    // and evicts the next oldest
    oldest = keys[0];
    issue_updates('{key_x, oldest}, '{counter_t'(20), counter_t'(21)});

    // The next oldest reports again while the new key hits through the bypass
    issue_updates('{keys[1], key_x}, '{counter_t'(22), counter_t'(23)});
    issue_updates('{oldest}, '{counter_t'(24)});

    // A full filter fed back to back with one more key than it holds
    keys.delete();
    estimates.delete();
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned i = 0; i <= FilterEntries; i++) begin
        keys.push_back(key_t'(i) ^ key_a);
        estimates.push_back(CounterMax);
      end
    end
    issue_updates(keys, estimates);

    // A key reports again after the marker, with the new threshold
    issue_marker(counter_t'(7));
    issue_updates('{key_x, key_x}, '{counter_t'(6), counter_t'(7)});
    issue_updates('{key_x}, '{counter_t'(8)});

    // Threshold 0 turns reporting off
    issue_marker('0);
    issue_updates('{key_a, key_b}, '{CounterMax, counter_t'(1)});

    // The largest threshold reports only saturated estimates
    issue_marker(CounterMax);
    issue_updates('{key_a, key_b, key_a}, '{CounterMax - 1, CounterMax, CounterMax});
  endtask

  // Run until every report has left and every credit is back
  task automatic drain();
    int unsigned waited;
    ready_pct = 100;
    stall_pct = 0;
    stall_left = 0;
    waited = 0;
    while ((expect_q.size() != 0 || !pipeline_empty() || busy || marker_in_flight
            || credits != ReportFifoDepth) && waited < DrainCycles) begin
      idle_cycle();
      waited++;
    end
    repeat (4) idle_cycle();
    if (waited >= DrainCycles) begin
      $error("drain: %0d reports outstanding, %0d credits held, busy %b after %0d cycles",
             expect_q.size(), credits, busy, waited);
      errors++;
    end
  endtask

  // Compare the event counts with the reference at a quiet point
  task automatic check_totals(string label);
    $display("[%0t] %s: %0d reports and %0d evictions, expected %0d and %0d", $time, label,
             seen_reports, seen_evicts, expect_reports, expect_evicts);
    if (seen_reports != expect_reports || seen_evicts != expect_evicts) begin
      $error("%s: event counts differ from the reference", label);
      errors++;
    end
    if (busy) begin
      $error("%s: busy with nothing in flight", label);
      errors++;
    end
    if (markers_seen != markers_issued) begin
      $error("%s: %0d markers seen, %0d issued", label, markers_seen, markers_issued);
      errors++;
    end
    total_reports += seen_reports;
    total_evicts += seen_evicts;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    result = '0;
    key_head[0] = 'x;
    key_head[1] = 'x;
    key_valid = '0;
    tready = 1'b0;
    cfg_load = 1'b0;
    epoch_cfg = '0;
    epoch = '0;
    foreach (core_stage[i]) begin
      core_stage[i] = '0;
    end
    key_fifo.delete();
    filter_model.delete();
    expect_q.delete();
    popped_expect = 0;
    credits = ReportFifoDepth;
    model_threshold = '0;
    model_epoch = '0;
    marker_in_flight = 1'b0;
    stage_pending = 1'b0;
    stage_threshold = '0;
    load_pending = 1'b0;
    updates_since_marker = 0;
    expect_reports = 0;
    expect_evicts = 0;
    seen_reports = 0;
    seen_evicts = 0;
    markers_issued = 0;
    markers_seen = 0;
    stall_left = 0;
    repeat (3) @(negedge clk);
    if (tvalid !== 1'b0 || credit_return !== '0 || marker_seen !== 1'b0) begin
      $error("outputs active during reset");
      errors++;
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned length;
    string failure;
    length = cycles_per_mix(6000);
    $display("Reporter test: %0d slots, %0d filter entries, report FIFO %0d, %0d-bit key",
             NumSlots, FilterEntries, ReportFifoDepth, KeyWidth);
    cycles = 0;
    updates = 0;
    pair_repeats = 0;
    loads = 0;
    transfers = 0;
    credit_starved = 0;
    errors = 0;
    total_reports = 0;
    total_evicts = 0;
    apply_reset();

    directed();
    phase("repeats", length, 3, "low", 80, 0, 90, 0);
    phase("three filters of keys", length, 3 * FilterEntries, "low", 90, 0, 80, 2);
    phase("one key more than the filter", length, FilterEntries + 1, "low", 90, 1, 70, 0);
    phase("threshold 0", length / 4, 8, "zero", 90, 0, 90, 0);
    phase("backpressure", length, 2 * FilterEntries, "low", 100, 1, 10, 10);
    phase("markers", length, FilterEntries / 2 + 2, "mixed", 70, 20, 80, 2);
    drain();
    check_totals("before reset");

    // Reset with updates, reports and a marker in flight
    phase("interrupted", length / 4, FilterEntries, "low", 90, 20, 30, 0);
    $display("[%0t] reset in flight", $time);
    @(negedge clk);
    apply_reset();
    directed();
    phase("after reset", length, FilterEntries + 3, "mixed", 90, 5, 60, 2);
    drain();
    check_totals("end");

    $display("%0d cycles, %0d updates, %0d reports, %0d evictions, %0d markers, %0d loads", cycles,
             updates, transfers, total_evicts, markers_seen, loads);
    $display("%0d same-key pairs, %0d cycles short of credits", pair_repeats, credit_starved);
    failure = $sformatf("%0d errors", errors);
    finish_test(
        errors == 0 && total_evicts > 0 && credit_starved > 0
                && (NumSlots == 1 || pair_repeats > 0),
        failure);
  end

endmodule

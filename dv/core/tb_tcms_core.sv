// Update core testbench

module tb_tcms_core;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_ref_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned IqFreeWidth = $clog2(IssueQueueDepth + 1);
  localparam int unsigned RecordDepth = 4096;
  localparam int unsigned DistanceBins = 8;
  localparam int unsigned StallLimit = 3000;
  localparam int unsigned FlushLimit = 256;
  localparam int unsigned ClearLimit = ClearWords + 64;
  localparam int unsigned DrainLimit =
      NumRows * BankGroups * PairWords * 4 + NumRows * RegionsPerRow * 2 + 256;
  localparam weight_t MaxWeight = '1;

  typedef struct {
    bit          marker;
    counter_t    estimate;
    int unsigned seq;
  } expect_t;

  // One accepted update, kept for dependence distances
  typedef struct {
    bit              valid;
    int unsigned     seq;
    tuple_t          tuple;
    int unsigned     epoch;
    bit              done;
    longint unsigned result_cycle;
    int              older_seq;
    bit              older_full;
    int unsigned     target_seq;
  } record_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = !clk;
  end

  // Core ports
  hash_beat_t                                          beat;
  logic       [    IqFreeWidth-1:0]                    iq_free;
  result_t                                             result;
  logic       [        SlotWidth:0]                    credit_return;
  logic                                                active_copy;
  logic                                                flush_done;
  drain_rd_t                                           drain_rd;
  counter_t   [CountersPerBeat-1:0][              1:0] drain_rdata;
  drain_wr_t                                           drain_wr;
  logic       [        NumRows-1:0][RegionsPerRow-1:0] touched;
  logic                                                touch_clr;
  row_t                                                touch_clr_row;
  region_t                                             touch_clr_region;
  logic                                                clearing;
  logic       [        SlotWidth:0]                    folds;
  logic                                                idle;

  tcms_core u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .test_en_i         (1'b0),
      .beat_i            (beat),
      .iq_free_o         (iq_free),
      .result_o          (result),
      .credit_return_i   (credit_return),
      .active_copy_o     (active_copy),
      .flush_done_o      (flush_done),
      .drain_rd_i        (drain_rd),
      .drain_rdata_o     (drain_rdata),
      .drain_wr_i        (drain_wr),
      .touched_o         (touched),
      .touch_clr_i       (touch_clr),
      .touch_clr_row_i   (touch_clr_row),
      .touch_clr_region_i(touch_clr_region),
      .clearing_o        (clearing),
      .folds_o           (folds),
      .idle_o            (idle)
  );

  // Credit returns
  logic            credit_hold;
  int unsigned     credit_min_delay;
  int unsigned     credit_max_delay;
  int unsigned     credits_outstanding;
  longint unsigned credits_returned;

  tcms_core_credit_bfm u_credit (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .result_i       (result),
      .credit_return_o(credit_return),
      .hold_i         (credit_hold),
      .min_delay_i    (credit_min_delay),
      .max_delay_i    (credit_max_delay),
      .outstanding_o  (credits_outstanding),
      .returned_o     (credits_returned)
  );

  // Drain of the shadow copy after every flush
  int unsigned                            drain_gap_percent;
  logic                                   drain_busy;
  logic                                   drain_clearing_touch;
  logic                                   drain_data_valid;
  drain_rd_t                              drain_data_at;
  counter_t    [CountersPerBeat-1:0][1:0] drain_data;

  tcms_core_drain_bfm u_drain (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .start_i           (flush_done === 1'b1),
      .gap_percent_i     (drain_gap_percent),
      .drain_rd_o        (drain_rd),
      .drain_rdata_i     (drain_rdata),
      .drain_wr_o        (drain_wr),
      .touch_clr_o       (touch_clr),
      .touch_clr_row_o   (touch_clr_row),
      .touch_clr_region_o(touch_clr_region),
      .busy_o            (drain_busy),
      .clearing_touch_o  (drain_clearing_touch),
      .data_valid_o      (drain_data_valid),
      .data_at_o         (drain_data_at),
      .data_o            (drain_data)
  );

  // Testbench state
  tcms_ref_model model;
  expect_t expected[$];
  counter_t explicit_expect[int unsigned];
  record_t records[RecordDepth];
  int last_toucher[2][NumRows][RowCounters];
  int unsigned toucher_epoch[2][NumRows][RowCounters];
  int unsigned distance_count[2][DistanceBins];
  string test_name;
  int unsigned seed;
  longint unsigned max_cycles;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned max_errors;
  int unsigned seq_next;
  longint unsigned push_cycle;
  int unsigned pushed_now;
  longint unsigned results_total;
  longint unsigned updates_pushed;
  longint unsigned markers_pushed;
  longint unsigned folds_total;
  longint unsigned folds_predicted;
  int unsigned resets_applied;
  longint unsigned full_cycles;
  longint unsigned last_progress;
  int unsigned markers_at_commit;
  longint unsigned marker_commit_cycle;
  bit drain_pending;
  bit drain_running;
  bit touch_checked;
  int unsigned drain_finish_wait;
  longint unsigned drain_start_cycle;
  longint unsigned drains_done;
  bit expect_touched[NumRows][RegionsPerRow];
  bit clear_seen;
  bit in_reset;
  longint unsigned reset_release_cycle;
  bit stop_traffic;
  int unsigned progress_step;

  // Fresh counters for directed cases
  int unsigned next_word[NumRows][BanksPerRow];
  int unsigned next_bank[NumRows];
  bit [BanksPerRow-1:0] avoid_banks[NumRows];

  // Report an error, and stop once too many have been seen
  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
    if (errors >= max_errors) begin
      $display("[%0d] stopping after %0d errors", cycle, errors);
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  function automatic void note(string message);
    $display("[%0d] %s: %s", cycle, test_name, message);
  endfunction

  // Dependence records
  function automatic void clear_touchers();
    foreach (last_toucher[c, r, i]) begin
      last_toucher[c][r][i]  = -1;
      toucher_epoch[c][r][i] = 0;
    end
    foreach (records[k]) begin
      records[k].valid = 1'b0;
    end
  endfunction

  function automatic void record_update(int unsigned seq, tuple_t tuple);
    record_t record;
    int      older;
    bit      copy;
    copy = model.active_copy();
    older = -1;
    record = '{
        valid: 1'b1,
        seq: seq,
        tuple: tuple,
        epoch: model.epoch_count(),
        done: 1'b0,
        result_cycle: 0,
        older_seq: -1,
        older_full: 1'b0,
        target_seq: seq
    };
    for (int unsigned r = 0; r < NumRows; r++) begin
      if (last_toucher[copy][r][tuple[r]] >= 0 &&
          toucher_epoch[copy][r][tuple[r]] == model.epoch_count() &&
          last_toucher[copy][r][tuple[r]] > older) begin
        older = last_toucher[copy][r][tuple[r]];
      end
      last_toucher[copy][r][tuple[r]]  = int'(seq);
      toucher_epoch[copy][r][tuple[r]] = model.epoch_count();
    end
    if (older >= 0 && records[older % RecordDepth].valid &&
        records[older % RecordDepth].seq == older) begin
      record.older_seq  = older;
      record.older_full = records[older%RecordDepth].tuple == tuple;
    end
    records[seq%RecordDepth] = record;
  endfunction

  // Distance in result cycles to the youngest older update sharing a counter
  function automatic void record_result(int unsigned seq);
    int unsigned slot;
    int unsigned older_slot;
    int unsigned target_slot;
    longint unsigned distance;
    slot = seq % RecordDepth;
    if (!records[slot].valid || records[slot].seq != seq) begin
      return;
    end
    records[slot].done = 1'b1;
    records[slot].result_cycle = cycle;
    if (records[slot].older_seq >= 0) begin
      older_slot = records[slot].older_seq % RecordDepth;
      if (records[older_slot].valid && records[older_slot].done &&
          records[older_slot].seq == records[slot].older_seq) begin
        distance = cycle - records[older_slot].result_cycle;
        if (distance >= DistanceBins) begin
          distance = DistanceBins - 1;
        end
        distance_count[records[slot].older_full][distance]++;

        // Predict the fold: a full match whose group target issued at most two cycles earlier
        if (records[slot].older_full) begin
          target_slot = records[older_slot].target_seq % RecordDepth;
          if (records[target_slot].valid && records[target_slot].done &&
              records[target_slot].seq == records[older_slot].target_seq &&
              cycle - records[target_slot].result_cycle <= 2) begin
            records[slot].target_seq = records[older_slot].target_seq;
            folds_predicted++;
          end
        end
      end
    end
  endfunction

  // Accepted beat into the model, lane 0 first
  function automatic void apply_beat(hash_beat_t beat_in);
    counter_t estimate;
    if (beat_in.marker) begin
      if (!model.marker()) begin
        fail("marker accepted before the shadow copy was drained");
      end
      expected.push_back('{marker: 1'b1, estimate: '0, seq: 0});
      markers_pushed++;
      drain_pending = 1'b1;
      return;
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (beat_in.valid[l]) begin
        record_update(seq_next, beat_in.tuple[l]);
        estimate = model.update(beat_in.tuple[l], beat_in.weight[l]);
        expected.push_back('{marker: 1'b0, estimate: estimate, seq: seq_next});
        seq_next++;
        updates_pushed++;
      end
    end
  endfunction

  function automatic int unsigned beat_entries(hash_beat_t beat_in);
    return beat_in.marker ? 1 : $countones(beat_in.valid);
  endfunction

  // Push one beat at the falling edge once the queue, the clear and the drain allow it
  task automatic drive(input hash_beat_t beat_in);
    int unsigned need;
    need = beat_entries(beat_in);
    @(negedge clk);
    if (need == 0) begin
      return;
    end
    while (rst_n !== 1'b1 || !clear_seen || clearing !== 1'b0 || iq_free < need ||
           (beat_in.marker && drain_pending)) begin
      @(negedge clk);
    end
    beat       = beat_in;
    push_cycle = cycle + 1;
    pushed_now = need;
    apply_beat(beat_in);
    @(posedge clk);
    beat <= '0;
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Single update on lane 0; returns its sequence number
  task automatic send1(input tuple_t tuple, input weight_t weight, output int unsigned seq);
    hash_beat_t beat_in;
    beat_in           = '0;
    beat_in.valid[0]  = 1'b1;
    beat_in.tuple[0]  = tuple;
    beat_in.weight[0] = weight;
    seq               = seq_next;
    drive(beat_in);
  endtask

  // Two updates in one beat where the build has two lanes, else back to back
  task automatic send2(input tuple_t tuple0, input weight_t weight0, input tuple_t tuple1,
                       input weight_t weight1, output int unsigned seq);
    hash_beat_t  beat_in;
    int unsigned lane;
    int unsigned dummy;
    lane = 1;
    seq  = seq_next;
    if (NumLanes < 2) begin
      send1(tuple0, weight0, dummy);
      send1(tuple1, weight1, dummy);
      return;
    end
    beat_in              = '0;
    beat_in.valid[0]     = 1'b1;
    beat_in.tuple[0]     = tuple0;
    beat_in.weight[0]    = weight0;
    beat_in.valid[lane]  = 1'b1;
    beat_in.tuple[lane]  = tuple1;
    beat_in.weight[lane] = weight1;
    drive(beat_in);
  endtask

  task automatic send_marker();
    hash_beat_t beat_in;
    beat_in        = '0;
    beat_in.marker = 1'b1;
    drive(beat_in);
  endtask

  function automatic void expect_value(int unsigned seq, counter_t value);
    explicit_expect[seq] = value;
  endfunction

  // Counter allocation for directed cases
  function automatic void reset_fresh();
    foreach (next_word[r, b]) begin
      next_word[r][b] = 0;
    end
    foreach (next_bank[r]) begin
      next_bank[r]   = 0;
      avoid_banks[r] = '0;
    end
  endfunction

  function automatic index_t fresh_index(int unsigned row, int unsigned bank);
    index_t index;
    index = make_index(bank, next_word[row][bank] % BankWords);
    next_word[row][bank]++;
    return index;
  endfunction

  function automatic int unsigned fresh_bank(int unsigned row);
    int unsigned bank;
    for (int k = 0; k < BanksPerRow; k++) begin
      bank = next_bank[row];
      next_bank[row] = (bank + 1) % BanksPerRow;
      if (!avoid_banks[row][bank]) begin
        return bank;
      end
    end
    return next_bank[row];
  endfunction

  function automatic tuple_t fresh_tuple();
    tuple_t tuple;
    for (int unsigned r = 0; r < NumRows; r++) begin
      tuple[r] = fresh_index(r, fresh_bank(r));
    end
    return tuple;
  endfunction

  function automatic tuple_t random_tuple(int unsigned space);
    tuple_t tuple;
    for (int unsigned r = 0; r < NumRows; r++) begin
      tuple[r] = index_t'($urandom_range(space - 1));
    end
    return tuple;
  endfunction

  function automatic weight_t random_weight();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 45) begin
      return 1;
    end else if (pick < 75) begin
      return weight_t'($urandom_range(255));
    end else if (pick < 93) begin
      return weight_t'($urandom);
    end else if (pick < 97) begin
      return MaxWeight;
    end
    return 0;
  endfunction

  // Wait until every result is in and the last drain has finished
  task automatic wait_quiet();
    while (expected.size() != 0 || drain_pending || markers_at_commit != 0) begin
      @(negedge clk);
    end
  endtask

  // Reset the core and everything that mirrors it
  task automatic apply_reset(input int unsigned cycles, input bit mid_cycle);
    beat = '0;
    @(negedge clk);
    if (mid_cycle) begin
      #($urandom_range(ClockPeriod / 2 - 1, 1));
    end
    in_reset = 1'b1;
    rst_n    = 1'b0;
    beat     = '0;
    resets_applied++;
    repeat (cycles) @(negedge clk);
    model.reset();
    expected.delete();
    explicit_expect.delete();
    clear_touchers();
    markers_at_commit   = 0;
    drain_pending       = 1'b0;
    drain_running       = 1'b0;
    drain_finish_wait   = 0;
    clear_seen          = 1'b0;
    rst_n               = 1'b1;
    in_reset            = 1'b0;
    reset_release_cycle = cycle + 1;
    note("reset released");
  endtask

  // Check one clock cycle of core outputs
  function automatic void check_cycle();
    expect_t     entry;
    int unsigned in_flight;
    int unsigned slots;
    bit          known;

    // Outputs known out of reset
    known = !$isunknown(
        {
          result.marker,
          result.valid,
          flush_done,
          active_copy,
          clearing,
          idle,
          iq_free,
          folds,
          touched
        }
    );
    if (!known) begin
      fail($sformatf(
           "unknown control output: marker %b valid %b flush_done %b active %b clearing %b idle %b iq_free %b folds %b",
           result.marker,
           result.valid,
           flush_done,
           active_copy,
           clearing,
           idle,
           iq_free,
           folds
           ));
    end

    // Clear sweep after reset
    if (clearing === 1'b1) begin
      clear_seen = 1'b1;
    end
    if (cycle == reset_release_cycle && clearing !== 1'b1) begin
      fail("clearing_o low in the first cycle after reset");
      clear_seen = 1'b1;
    end
    if (clearing === 1'b1 && cycle - reset_release_cycle > ClearLimit) begin
      fail("reset clear does not end");
    end

    // Idle only when nothing is queued, in flight, flushing or clearing
    in_flight = expected.size() - ((push_cycle == cycle) ? pushed_now : 0);
    if (idle === 1'b1 && (in_flight != 0 || clearing === 1'b1 ||
                          (markers_at_commit != 0 && flush_done !== 1'b1))) begin
      fail($sformatf(
           "idle_o asserted with %0d updates in flight, clearing %b, flush pending %0d",
           in_flight,
           clearing,
           markers_at_commit
           ));
    end

    // Marker result
    if (result.marker === 1'b1) begin
      if (result.valid !== '0) begin
        fail($sformatf("marker result with valid %b", result.valid));
      end
      if (expected.size() == 0) begin
        fail("marker result with nothing expected");
      end else begin
        entry = expected.pop_front();
        if (!entry.marker) begin
          fail($sformatf("marker result where update %0d was expected", entry.seq));
        end
      end
      markers_at_commit++;
      marker_commit_cycle = cycle;
      last_progress = cycle;
    end

    // Update results in acceptance order, slot 0 first
    slots = 0;
    for (int s = 0; s < NumSlots; s++) begin
      if (result.valid[s] === 1'b1) begin
        slots++;
        results_total++;
        last_progress = cycle;
        if (expected.size() == 0) begin
          fail($sformatf("slot %0d result %0d with nothing expected", s, result.estimate[s]));
          continue;
        end
        entry = expected.pop_front();
        if (entry.marker) begin
          fail($sformatf("slot %0d update result where a marker was expected", s));
          continue;
        end
        if (result.estimate[s] !== entry.estimate) begin
          fail($sformatf(
               "update %0d (slot %0d): estimate %0d, expected %0d",
               entry.seq,
               s,
               result.estimate[s],
               entry.estimate
               ));
        end
        if (explicit_expect.exists(entry.seq)) begin
          if (entry.estimate !== explicit_expect[entry.seq]) begin
            fail($sformatf(
                 "update %0d: model estimate %0d, directed value %0d",
                 entry.seq,
                 entry.estimate,
                 explicit_expect[entry.seq]
                 ));
          end
          explicit_expect.delete(entry.seq);
        end
        record_result(entry.seq);
        if (results_total % progress_step == 0) begin
          note($sformatf(
               "%0d results checked, %0d folds, %0d drains", results_total, folds_total, drains_done
               ));
        end
      end
    end
    if (slots == NumSlots) begin
      full_cycles++;
    end
    if (folds !== 'x) begin
      folds_total += folds;
    end

    // Flush after each marker commit, then drain the shadow copy
    if (markers_at_commit != 0 && flush_done !== 1'b1 && cycle - marker_commit_cycle > FlushLimit) begin
      fail("no flush_done after a marker committed");
      markers_at_commit = 0;
    end
    if (flush_done === 1'b1) begin
      if (markers_at_commit == 0) begin
        fail("flush_done without a committed marker");
      end else begin
        markers_at_commit--;
      end
      if (active_copy !== model.active_copy()) begin
        fail($sformatf(
             "active_copy_o %b after the flush, expected %b", active_copy, model.active_copy()));
      end
      if (drain_running) begin
        fail("flush_done while the previous drain runs");
      end
      drain_running     = 1'b1;
      touch_checked     = 1'b0;
      drain_start_cycle = cycle;
      for (int unsigned r = 0; r < NumRows; r++) begin
        for (int unsigned g = 0; g < RegionsPerRow; g++) begin
          expect_touched[r][g] = model.region_has_counts(r, g);
        end
      end
    end
    check_drain();

    // Progress watchdog
    if (expected.size() == 0 || credit_hold) begin
      last_progress = cycle;
    end else if (cycle - last_progress > StallLimit) begin
      fail($sformatf(
           "no result for %0d cycles with %0d expected (head update %0d)",
           StallLimit,
           expected.size(),
           expected[0].seq
           ));
      $display("TEST FAILED");
      $finish;
    end
    if (cycle > max_cycles) begin
      fail($sformatf("cycle watchdog: %0d cycles", max_cycles));
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // Drain data against the image of the finished epoch
  function automatic void check_drain();
    index_t index;
    counter_t image_value;
    int unsigned touched_misses;

    if (drain_data_valid) begin
      if (!drain_running) begin
        fail("drain data outside a drain");
      end
      for (int unsigned b = 0; b < CountersPerBeat; b++) begin
        for (int unsigned h = 0; h < 2; h++) begin
          index = drain_index(drain_data_at.group, drain_data_at.pair, b, h);
          image_value = model.image(drain_data_at.row, index);
          if (drain_data[b][h] !== image_value) begin
            fail($sformatf(
                 "drain row %0d index %0d (bank %0d word %0d): read %0d, image %0d",
                 drain_data_at.row,
                 index,
                 index_bank(
                     index
                 ),
                 index_word(
                     index
                 ),
                 drain_data[b][h],
                 image_value
                 ));
          end
          model.drain_clear(drain_data_at.row, index);
        end
      end
    end

    // Touched bits cover every region with counts
    if (drain_running && drain_clearing_touch && !touch_checked) begin
      touch_checked  = 1'b1;
      touched_misses = 0;
      for (int unsigned r = 0; r < NumRows; r++) begin
        for (int unsigned g = 0; g < RegionsPerRow; g++) begin
          if (expect_touched[r][g] && touched[r][g] !== 1'b1) begin
            touched_misses++;
            if (touched_misses <= 4) begin
              fail($sformatf("row %0d region %0d holds counts but its touched bit is clear", r, g));
            end
          end
        end
      end
    end

    // Drain end: touched bits cleared and the image fully taken
    if (drain_running && touch_checked && !drain_busy && drain_finish_wait == 0) begin
      drain_finish_wait = 2;
    end else if (drain_finish_wait != 0) begin
      drain_finish_wait--;
      if (drain_finish_wait == 0) begin
        if (touched !== '0) begin
          fail($sformatf("touched bits left set after the drain cleared them: %h", touched));
        end
        if (!model.shadow_is_zero()) begin
          fail("drain ended before the whole image was read");
        end
        drain_running = 1'b0;
        drain_pending = 1'b0;
        drains_done++;
      end
    end
    if (drain_running && cycle - drain_start_cycle > DrainLimit) begin
      fail("drain does not end");
      drain_running = 1'b0;
      drain_pending = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (rst_n === 1'b1 && !in_reset) begin
      check_cycle();
    end
  end

  // Port rules of the caller
  PushWithinFree_A :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) beat_entries(beat) <= iq_free)
  else $error("pushed beyond iq_free_o");

  NoPushWhileClearing_A :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) clearing |-> beat_entries(beat) == 0)
  else $error("pushed while clearing_o is high");

  EstimateKnown_A :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
                   result.valid[0] === 1'b1 |-> !$isunknown(
      result.estimate[0]
  ))
  else $error("result estimate unknown");

  DrainDataKnown_A :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) drain_data_valid |-> !$isunknown(
      drain_data
  ))
  else $error("drain data unknown");

  `include "tb_tcms_core_cases.svh"

  // Cache paths and forward sources reached, with the goals of the directed cases
  function automatic longint unsigned forwards(int path, int stage, int victim);
    return tcms_core_probe_pkg::path_forwards[path][stage][victim];
  endfunction

  function automatic void report_paths();
    string names[3];
    string line;
    names = '{"hit", "allocate", "bypass"};
    for (int p = 0; p < 3; p++) begin
      line = "";
      for (int v = 0; v < 2; v++) begin
        line = {
          line,
          $sformatf(
              " %s none %0d C %0d H1 %0d H2 %0d",
              v ? "| victim" : "",
              forwards(
                  p, 0, v
              ),
              forwards(
                  p, 1, v
              ),
              forwards(
                  p, 2, v
              ),
              forwards(
                  p, 3, v
              )
          )
        };
      end
      note($sformatf("row accesses through %s:%s", names[p], line));
    end
    note($sformatf(
         "%0d victim write-backs, folds at distance 0 %0d, 1 %0d, 2 %0d",
         tcms_core_probe_pkg::victim_writebacks,
         tcms_core_probe_pkg::fold_distances[0],
         tcms_core_probe_pkg::fold_distances[1],
         tcms_core_probe_pkg::fold_distances[2]
         ));

    case (test_name)
      "dependences": begin
        for (int stage = 1; stage < 4; stage++) begin
          if (forwards(0, stage, 0) == 0) begin
            fail($sformatf("coverage goal missed: hit with a forward from stage %0d", stage));
          end
          if (forwards(1, stage, 0) + forwards(2, stage, 0) == 0) begin
            fail($sformatf("coverage goal missed: miss with a forward from stage %0d", stage));
          end
          if (forwards(0, stage, 1) + forwards(1, stage, 1) + forwards(2, stage, 1) == 0) begin
            fail($sformatf("coverage goal missed: victim forward from stage %0d", stage));
          end
        end
      end
      "stale_tag": begin
        if (forwards(0, 1, 1) + forwards(1, 1, 1) + forwards(2, 1, 1) == 0) begin
          fail("coverage goal missed: victim forward from C");
        end
      end
      "pair_word": begin
        // The issue rule delays a read that would meet a write of its pair word
        if (tcms_core_probe_pkg::pair_collisions != 0) begin
          fail($sformatf(
               "%0d reads of a pair word in the cycle of a write to its other half, expected none",
               tcms_core_probe_pkg::pair_collisions
               ));
        end
      end
      "same_tuple": begin
        for (int d = (NumLanes > 1) ? 0 : 1; d < 3; d++) begin
          if (tcms_core_probe_pkg::fold_distances[d] == 0) begin
            fail($sformatf("coverage goal missed: fold at distance %0d", d));
          end
        end
      end
      default: ;
    endcase
  endfunction

  // Summary of one run
  task automatic finish(input bit final_drain);
    int unsigned waited;
    wait_quiet();
    if (final_drain) begin
      note("final marker and drain");
      send_marker();
      wait_quiet();
    end

    // Idle after the work ends
    waited = 0;
    while (idle !== 1'b1 && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    if (idle !== 1'b1) begin
      fail("idle_o not asserted 64 cycles after the last result");
    end
    // No RAM or pipeline register enable once idle
    begin
      longint unsigned pipe_before;
      longint unsigned ram_before;
      repeat (32) @(negedge clk);
      pipe_before = tcms_core_probe_pkg::pipe_enables;
      ram_before  = tcms_core_probe_pkg::ram_enables;
      repeat (64) @(negedge clk);
      if (tcms_core_probe_pkg::pipe_enables != pipe_before ||
          tcms_core_probe_pkg::ram_enables != ram_before) begin
        fail($sformatf(
             "%0d pipeline register and %0d RAM enables in 64 cycles after 32 idle cycles",
             tcms_core_probe_pkg::pipe_enables - pipe_before,
             tcms_core_probe_pkg::ram_enables - ram_before
             ));
      end
      if (tcms_core_probe_pkg::ram_enables == 0) begin
        fail("the RAM probes saw no enable in the whole run");
      end
      note($sformatf(
           "%0d RAM enables, %0d pipeline register enables, %0d same-pair reads beside a one-half write, %0d beside a full write",
           tcms_core_probe_pkg::ram_enables,
           tcms_core_probe_pkg::pipe_enables,
           tcms_core_probe_pkg::pair_collisions,
           tcms_core_probe_pkg::half_collisions
           ));
    end
    report_paths();

    // Compare the folds reported with the fold rule applied to the observed issue cycles
    if (resets_applied != 0) begin
      note($sformatf(
           "%0d folds reported, %0d predicted; not compared because a reset dropped updates in flight",
           folds_total,
           folds_predicted
           ));
    end else if (folds_total != folds_predicted) begin
      fail($sformatf(
           "folds_o counted %0d folds, the fold rule gives %0d", folds_total, folds_predicted));
    end
    if (explicit_expect.size() != 0) begin
      fail($sformatf("%0d directed values never checked", explicit_expect.size()));
    end
    repeat (4) @(negedge clk);

    note($sformatf(
         "%0d updates, %0d markers, %0d results, %0d folds, %0d drains, %0d cycles",
         updates_pushed,
         markers_pushed,
         results_total,
         folds_total,
         drains_done,
         cycle
         ));
    for (int f = 0; f < 2; f++) begin
      string line;
      line = f ? "full tuple" : "partial   ";
      for (int d = 0; d < DistanceBins; d++) begin
        line = {line, $sformatf(" d%0d:%0d", d, distance_count[f][d])};
      end
      note($sformatf("dependences by result distance, %s", line));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // Test selection
  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random_mix";
    end
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 400000;
    end
    if (!$value$plusargs("max_errors=%d", max_errors)) begin
      max_errors = 20;
    end
    progress_step     = 2000;
    model             = new();
    cycle             = 0;
    errors            = 0;
    seq_next          = 0;
    push_cycle        = 0;
    pushed_now        = 0;
    results_total     = 0;
    updates_pushed    = 0;
    markers_pushed    = 0;
    folds_total       = 0;
    folds_predicted   = 0;
    resets_applied    = 0;
    full_cycles       = 0;
    last_progress     = 0;
    markers_at_commit = 0;
    drain_pending     = 1'b0;
    drain_running     = 1'b0;
    drain_finish_wait = 0;
    drains_done       = 0;
    clear_seen        = 1'b0;
    stop_traffic      = 1'b0;
    credit_hold       = 1'b0;
    credit_min_delay  = 0;
    credit_max_delay  = 4;
    drain_gap_percent = 0;
    beat              = '0;
    foreach (distance_count[f, d]) begin
      distance_count[f][d] = 0;
    end
    clear_touchers();
    reset_fresh();

    $display(
        "[0] %s: build with %0d lanes, %0d rows of %0d counters, %0d banks of %0d words, %0d ways",
        test_name, NumLanes, NumRows, RowCounters, BanksPerRow, BankWords, CacheWays);

    // Power-on reset
    in_reset = 1'b1;
    rst_n    = 1'b0;
    repeat (5) @(negedge clk);
    rst_n               = 1'b1;
    in_reset            = 1'b0;
    reset_release_cycle = cycle + 1;

    run_test(test_name);
    finish(1'b1);
  end

endmodule

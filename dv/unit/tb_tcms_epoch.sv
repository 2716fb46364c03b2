// Epoch manager testbench

module tb_tcms_epoch;
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned ProgressCycles = 1000000;
  localparam int unsigned ClearCycles = 130;

  `include "tb_tcms_common.svh"
  `include "tcms_reg_map.svh"

  // Inputs of one cycle
  typedef struct packed {
    logic        enable;
    logic        timer_en;
    logic        tick_en;
    logic [31:0] period;
    logic        swap_cmd;
    logic        tick;
    logic        clearing;
    logic        marker_take;
    logic        flush_done;
    logic        drain_done;
    logic        marker_seen;
  } inputs_t;

  logic        enable;
  logic        timer_en;
  logic        tick_en;
  logic [31:0] period;
  logic        swap_cmd;
  logic        epoch_tick;
  logic        clearing;
  logic        marker_req;
  logic        marker_take;
  logic        flush_done;
  logic        drain_start;
  logic        drain_done;
  logic        marker_seen;
  epoch_t      epoch;
  logic        swap_busy;
  logic        held;
  logic        held_event;
  logic        swap_event;
  logic        draining;

  tcms_epoch u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .timer_en_i   (timer_en),
      .tick_en_i    (tick_en),
      .period_i     (period),
      .swap_cmd_i   (swap_cmd),
      .epoch_tick_i (epoch_tick),
      .clearing_i   (clearing),
      .marker_req_o (marker_req),
      .marker_take_i(marker_take),
      .flush_done_i (flush_done),
      .drain_start_o(drain_start),
      .drain_done_i (drain_done),
      .marker_seen_i(marker_seen),
      .epoch_o      (epoch),
      .swap_busy_o  (swap_busy),
      .held_o       (held),
      .held_event_o (held_event),
      .swap_event_o (swap_event),
      .draining_o   (draining)
  );

  // Reference model of the swap rules
  logic        [31:0] model_count;
  logic               model_requested;
  logic               model_held;
  logic               model_in_progress;
  logic               model_drain_ended;
  logic               model_marker_passed;
  epoch_t             model_epoch;
  logic               model_sync_first;
  logic               model_sync_second;
  logic               model_sync_previous;
  logic               model_flush_previous;
  logic               model_drain_running;
  logic               model_request;

  // Level inputs set by the test, applied at the next step
  logic               level_enable;
  logic               level_timer_en;
  logic               level_tick_en;
  logic        [31:0] level_period;
  logic               level_tick;
  logic               level_clearing;

  // Intake, core and drain played by the testbench
  int unsigned        take_wait;
  int unsigned        take_wait_max;
  logic               take_blocked;
  longint unsigned    seen_at;
  longint unsigned    flush_at;
  longint unsigned    done_at;
  longint unsigned    drain_min;
  longint unsigned    drain_max;
  int unsigned        seen_max;
  logic               seen_late;

  // Pulses for the next step
  logic               release_pending;
  event               stepped;
  logic               next_swap_cmd;
  logic               previous_marker_req;
  logic        [31:0] previous_period;

  // Run state
  longint unsigned    cycles;
  longint unsigned    last_take;
  longint unsigned    last_request_rise;
  int unsigned        markers;
  int unsigned        held_events;
  int unsigned        requests;
  longint unsigned    max_cycles;

  `include "tb_tcms_cases.svh"

  task automatic model_reset();
    model_count          = '0;
    model_requested      = 1'b0;
    model_held           = 1'b0;
    model_in_progress    = 1'b0;
    model_drain_ended    = 1'b0;
    model_marker_passed  = 1'b0;
    model_epoch          = '0;
    model_sync_first     = 1'b0;
    model_sync_second    = 1'b0;
    model_sync_previous  = 1'b0;
    model_flush_previous = 1'b0;
    model_drain_running  = 1'b0;
  endtask

  // Check the outputs of one cycle and take the clock edge in the model
  task automatic model_cycle(inputs_t in);
    logic run;
    logic timer_request;
    logic tick_request;
    logic request;
    logic ending;
    logic busy;
    logic held_now;
    logic start;
    logic busy_expected;
    logic requested_now;
    logic draining_expected;

    // Requests of this cycle
    run           = in.enable && in.timer_en;
    timer_request = run && (33'(model_count) + 33'd1 >= 33'(in.period));
    tick_request  = in.tick_en && model_sync_second && !model_sync_previous;
    request       = timer_request || in.swap_cmd || tick_request;
    model_request = request;

    // A swap ends in the cycle in which both its drain and its marker are through
    ending = model_in_progress && (model_drain_ended || in.drain_done)
             && (model_marker_passed || in.marker_seen);
    busy = (model_in_progress && !ending) || in.marker_take;

    // Held when a swap is in progress, during the clear, or when one is held already
    held_now = request && (busy || in.clearing || model_held);
    start    = (request || model_held) && !busy && !in.clearing && !model_requested;

    if (request) begin
      requests++;
      if (int'(timer_request) + int'(in.swap_cmd) + int'(tick_request) > 1) begin
        hit("sources in one cycle");
      end
      if (model_requested && !in.marker_take) begin
        hit("merged into a requested marker");
      end
      if (ending && !model_held) begin
        hit("request in the last cycle of a swap");
      end
      if (ending && model_held) begin
        hit("request in the last cycle with a swap held");
      end
      if (in.marker_take) begin
        hit("request in the marker cycle");
      end
      if (in.clearing) begin
        hit("request during the clear");
      end
      if (held_now && model_held) begin
        hit("request merged into a held swap");
      end
    end
    if (model_held && start) begin
      hit(ending ? "held swap after the swap" : "held swap after the clear");
    end
    if (timer_request) begin
      hit("timer request");
    end
    if (tick_request) begin
      hit("tick request");
    end

    // Outputs
    busy_expected     = model_in_progress || in.marker_take;
    draining_expected = model_flush_previous || model_drain_running;
    requested_now     = model_requested || (model_held && !model_in_progress && !in.clearing);
    if (marker_req !== requested_now) begin
      fail($sformatf("marker request %b, expected %b", marker_req, requested_now));
    end
    if (held_event !== held_now) begin
      fail($sformatf("held event %b, expected %b", held_event, held_now));
    end
    if (held !== model_held) begin
      fail($sformatf("held %b, expected %b", held, model_held));
    end
    if (swap_event !== in.marker_take) begin
      fail($sformatf("swap event %b with marker take %b", swap_event, in.marker_take));
    end
    if (epoch !== model_epoch) begin
      fail($sformatf("epoch %0d, expected %0d", epoch, model_epoch));
    end
    if (swap_busy !== busy_expected) begin
      fail($sformatf("swap busy %b, expected %b%s", swap_busy, busy_expected,
                     in.marker_take ? " in the cycle the marker is taken" : ""));
    end
    if (drain_start !== model_flush_previous) begin
      fail($sformatf("drain start %b, expected %b", drain_start, model_flush_previous));
    end
    if (draining !== draining_expected) begin
      fail($sformatf("draining %b, expected %b", draining, draining_expected));
    end
    held_events += int'(held_now);

    // State after the edge
    if (in.marker_take) begin
      model_requested = 1'b0;
    end else if (start) begin
      model_requested = 1'b1;
    end
    if (start) begin
      model_held = 1'b0;
    end else if (held_now) begin
      model_held = 1'b1;
    end else if (in.marker_take) begin
      model_held = 1'b0;
    end
    if (in.marker_take) begin
      model_drain_ended   = 1'b0;
      model_marker_passed = 1'b0;
    end else begin
      model_drain_ended   = model_drain_ended || (model_in_progress && in.drain_done);
      model_marker_passed = model_marker_passed || (model_in_progress && in.marker_seen);
    end
    if (in.marker_take) begin
      model_in_progress = 1'b1;
    end else if (ending) begin
      model_in_progress = 1'b0;
    end
    if (in.marker_take || timer_request) begin
      model_count = '0;
    end else if (run) begin
      model_count = model_count + 1;
    end
    model_epoch          = model_epoch + epoch_t'(in.marker_take);
    model_sync_previous  = model_sync_second;
    model_sync_second    = model_sync_first;
    model_sync_first     = in.tick;
    model_drain_running  = (model_flush_previous || model_drain_running) && !in.drain_done;
    model_flush_previous = in.flush_done;
  endtask

  // Intake, core and drain responses of this cycle
  function automatic inputs_t environment();
    inputs_t in;
    in             = '0;
    in.enable      = level_enable;
    in.timer_en    = level_timer_en;
    in.tick_en     = level_tick_en;
    in.period      = level_period;
    in.tick        = level_tick;
    in.clearing    = level_clearing;
    in.swap_cmd    = next_swap_cmd;
    in.marker_take = 1'b0;
    if (marker_req && !take_blocked && take_wait == 0) begin
      in.marker_take = 1'b1;
    end
    in.marker_seen = seen_at != 0 && cycles == seen_at;
    in.flush_done  = flush_at != 0 && cycles == flush_at;
    in.drain_done  = done_at != 0 && cycles == done_at;
    return in;
  endfunction

  // Plan the swap that starts with a marker in this cycle
  task automatic plan_swap();
    longint unsigned drain_start_at;
    flush_at       = cycles + longint'($urandom_range(20, 1));
    drain_start_at = flush_at + 1;
    done_at        = drain_start_at + drain_min + longint'($urandom_range(drain_max - drain_min));
    seen_at        = cycles + longint'($urandom_range(seen_max, 1));
    if (seen_late && $urandom_range(3) == 0) begin
      seen_at = done_at + longint'($urandom_range(30));
    end
  endtask

  // Clock engine: drive at the falling edge, check, then let the rising edge come. Only this
  // block calls the model, and the tests wait for it one cycle at a time.
  always @(negedge clk) begin
    inputs_t in;
    if (release_pending) begin
      rst_n           = 1'b1;
      release_pending = 1'b0;
    end
    in          = environment();
    enable      = in.enable;
    timer_en    = in.timer_en;
    tick_en     = in.tick_en;
    period      = in.period;
    swap_cmd    = in.swap_cmd;
    epoch_tick  = in.tick;
    clearing    = in.clearing;
    marker_take = in.marker_take;
    flush_done  = in.flush_done;
    drain_done  = in.drain_done;
    marker_seen = in.marker_seen;
    #0.5;
    if (rst_n) begin
      if (marker_req && !previous_marker_req) begin
        last_request_rise = cycles;
      end
      if (in.period != previous_period && (in.enable && in.timer_en)
          && model_count + 1 >= in.period) begin
        hit("PERIOD at or below the count");
      end
      model_cycle(in);
      if (in.marker_take) begin
        markers++;
        last_take = cycles;
        plan_swap();
        take_wait = $urandom_range(take_wait_max);
      end else if (marker_req && take_wait > 0) begin
        take_wait--;
      end
      if (in.drain_done) begin
        done_at = 0;
      end
      if (in.marker_seen) begin
        seen_at = 0;
      end
      if (in.flush_done) begin
        flush_at = 0;
      end
    end
    next_swap_cmd       = 1'b0;
    previous_marker_req = marker_req;
    previous_period     = in.period;
    cycles++;
    if (cycles % ProgressCycles == 0) begin
      $display("[%0t] %0d cycles, %0d markers, %0d held events, %0d errors", $time, cycles,
               markers, held_events, errors);
    end
    if (cycles >= max_cycles) begin
      $error("watchdog: %0d cycles", cycles);
      $display("TEST FAILED: watchdog");
      $finish;
    end
    ->stepped;
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic steps(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) begin
      step();
    end
  endtask

  task automatic command();
    next_swap_cmd = 1'b1;
    step();
  endtask

  // Raise or lower the tick, holding it for the two cycles the interface asks for
  task automatic tick_edge(logic level);
    level_tick = level;
    steps(2);
  endtask

  // Run until no swap is in progress, requested or held
  task automatic settle();
    int unsigned waited;
    waited = 0;
    while ((model_in_progress || model_requested || model_held || marker_req) && waited < 2000) begin
      step();
      waited++;
    end
    if (waited >= 2000) begin
      fail("swap did not finish within 2000 cycles");
    end
  endtask

  task automatic apply_reset();
    rst_n          = 1'b0;
    level_enable   = 1'b0;
    level_timer_en = 1'b0;
    level_tick_en  = 1'b0;
    level_period   = PeriodMin;
    level_tick     = 1'b0;
    level_clearing = 1'b1;
    next_swap_cmd  = 1'b0;
    take_wait      = 0;
    take_blocked   = 1'b0;
    seen_at        = 0;
    flush_at       = 0;
    done_at        = 0;
    model_reset();
    steps(3);
    if (marker_req !== 1'b0 || held !== 1'b0 || swap_busy !== 1'b0 || epoch !== '0
        || drain_start !== 1'b0 || draining !== 1'b0) begin
      fail("outputs not at reset values during reset");
    end
    release_pending = 1'b1;
    step();
  endtask

  // The clear after reset, with requests held until it ends
  task automatic clear_phase(logic with_requests);
    $display("[%0t] clear after reset%s", $time, with_requests ? " with requests" : "");
    level_clearing = 1'b1;
    for (int unsigned i = 0; i < ClearCycles; i++) begin
      if (with_requests && i % 40 == 7) begin
        next_swap_cmd = 1'b1;
      end
      step();
    end
    level_clearing = 1'b0;
    settle();
  endtask

  // Each source alone, then all three aimed at one cycle
  task automatic test_sources();
    longint unsigned command_cycle;
    longint unsigned edge_cycle;
    longint unsigned timer_take;
    int unsigned     held_before;
    int unsigned     markers_before;
    $display("[%0t] sources", $time);
    clear_phase(1'b1);
    level_enable = 1'b1;

    // Command: the marker is requested in the next cycle
    command_cycle = cycles;
    command();
    steps(1);
    if (last_request_rise != command_cycle + 1) begin
      fail($sformatf("command in cycle %0d, marker requested in cycle %0d", command_cycle,
                     last_request_rise));
    end
    settle();

    // Tick: about three cycles after the edge
    level_tick_en = 1'b1;
    steps(4);
    edge_cycle = cycles;
    tick_edge(1'b1);
    steps(4);
    tick_edge(1'b0);
    $display("[%0t] tick edge in cycle %0d, marker requested in cycle %0d", $time, edge_cycle,
             last_request_rise);
    if (last_request_rise != edge_cycle + 3) begin
      fail($sformatf("tick edge in cycle %0d, marker requested %0d cycles later", edge_cycle,
                     last_request_rise - edge_cycle));
    end
    settle();

    // Timer: requested in the cycle after it has counted PERIOD cycles since the marker
    level_timer_en = 1'b1;
    command();
    settle();
    timer_take = last_take;
    while (last_request_rise <= timer_take) begin
      step();
    end
    $display("[%0t] timer marker requested %0d cycles after the previous marker at PERIOD %0d",
             $time, last_request_rise - timer_take, level_period);
    if (last_request_rise - timer_take != longint'(level_period) + 1) begin
      fail($sformatf("timer request %0d cycles after the marker, expected PERIOD + 1 = %0d",
                     last_request_rise - timer_take, level_period + 1));
    end
    settle();

    // All three sources in one cycle make one swap: the tick rises two cycles ahead
    held_before    = held_events;
    markers_before = markers;
    while (model_count + 3 < level_period) begin
      step();
    end
    level_tick = 1'b1;
    steps(2);
    next_swap_cmd = 1'b1;
    step();
    level_tick = 1'b0;
    steps(2);
    settle();
    if (held_events != held_before || markers != markers_before + 1) begin
      fail($sformatf("requests of one cycle made %0d markers and %0d held events",
                     markers - markers_before, held_events - held_before));
    end
    if (!hits.exists("sources in one cycle")) begin
      fail("the three sources did not meet in one cycle");
    end
    level_timer_en = 1'b0;
    level_tick_en  = 1'b0;
  endtask

  // Requests while the marker waits merge, requests during a swap are held
  task automatic test_held();
    int unsigned     held_before;
    int unsigned     markers_before;
    longint unsigned end_cycle;
    $display("[%0t] held swaps", $time);
    clear_phase(1'b1);
    level_enable  = 1'b1;
    level_tick_en = 1'b1;

    // Requests while the marker waits at a full intake merge into it
    held_before    = held_events;
    markers_before = markers;
    take_blocked   = 1'b1;
    command();
    steps(3);
    command();
    tick_edge(1'b1);
    steps(3);
    tick_edge(1'b0);
    command();
    steps(5);
    take_blocked = 1'b0;
    settle();
    if (markers != markers_before + 1 || held_events != held_before) begin
      fail($sformatf("requests at a waiting marker: %0d markers and %0d held events",
                     markers - markers_before, held_events - held_before));
    end

    // Requests during a swap are held, counted per cycle, and start after the swap
    for (int unsigned round = 0; round < 12; round++) begin
      held_before = held_events;
      drain_min   = 40;
      drain_max   = 80;
      command();
      while (!model_in_progress) begin
        step();
      end
      steps($urandom_range(10));
      command();
      steps($urandom_range(5));
      next_swap_cmd = 1'b1;
      tick_edge(1'b1);
      steps(1);
      tick_edge(1'b0);
      if (held !== 1'b1) begin
        fail("STATUS.HELD is not set during the swap");
      end
      while (model_in_progress && !model_ending_next()) begin
        step();
      end
      end_cycle = cycles;
      if (round % 3 == 1) begin
        // One more request in the last cycle merges into the held swap
        next_swap_cmd = 1'b1;
      end
      step();
      step();
      if (last_request_rise != end_cycle + 1) begin
        fail($sformatf("swap ended in cycle %0d, held swap requested in cycle %0d", end_cycle,
                       last_request_rise));
      end
      settle();
    end

    // A request in the last cycle of a swap starts the next one at once
    for (int unsigned round = 0; round < 6; round++) begin
      held_before = held_events;
      command();
      while (!model_in_progress) begin
        step();
      end
      while (model_in_progress && !model_ending_next()) begin
        step();
      end
      end_cycle = cycles;
      next_swap_cmd = 1'b1;
      step();
      step();
      if (last_request_rise != end_cycle + 1 || held_events != held_before) begin
        fail($sformatf("request in the last cycle %0d: marker requested in cycle %0d, %0d held",
                       end_cycle, last_request_rise, held_events - held_before));
      end
      settle();
    end

    // A request in the cycle the marker is taken is held
    held_before   = held_events;
    take_wait_max = 0;
    take_wait     = 0;
    command();
    next_swap_cmd = 1'b1;
    step();
    settle();
    if (held_events != held_before + 1) begin
      fail($sformatf("request in the marker cycle: %0d held events", held_events - held_before));
    end
    take_wait_max = 3;
    level_tick_en = 1'b0;
  endtask

  // Whether the swap in progress ends in the next step
  function automatic logic model_ending_next();
    return model_in_progress && (model_drain_ended || (done_at != 0 && cycles == done_at))
           && (model_marker_passed || (seen_at != 0 && cycles == seen_at));
  endfunction

  // PERIOD changes act on the running count at once
  task automatic test_period();
    logic [31:0] high_period;
    $display("[%0t] period changes", $time);
    clear_phase(1'b0);
    high_period    = PeriodMin + 60_000;
    level_enable   = 1'b1;
    level_timer_en = 1'b1;

    // Lower PERIOD to the count, below it and just above it
    for (int unsigned round = 0; round < 8; round++) begin
      level_period = high_period;
      command();
      settle();
      steps($urandom_range(70_000, 41_000));
      if (round >= 6) begin
        // Lowered while the timer is paused, so the request waits for it to run
        level_timer_en = 1'b0;
        steps(3);
      end
      case (round % 4)
        0: level_period = PeriodMin;
        1: level_period = model_count;
        2: level_period = model_count + 1;
        default: level_period = model_count + 2;
      endcase
      steps(5);
      level_timer_en = 1'b1;
      while (!model_requested) begin
        step();
      end
      settle();
    end

    // Raise PERIOD above the count, and pause the timer on the way
    for (int unsigned round = 0; round < 4; round++) begin
      level_period = PeriodMin;
      command();
      settle();
      steps(30_000);
      level_period = PeriodMin + $urandom_range(30_000);
      steps($urandom_range(5_000));
      level_timer_en = 1'b0;
      steps($urandom_range(3_000, 1));
      level_timer_en = 1'b1;
      steps($urandom_range(5_000));
      level_enable = 1'b0;
      steps($urandom_range(3_000, 1));
      level_enable = 1'b1;
      while (!model_requested) begin
        step();
      end
      settle();
    end
    level_period = PeriodMin;
  endtask

  // Random sources, intake waits and swap lengths
  task automatic test_random(longint unsigned length);
    longint unsigned done;
    int unsigned     tick_hold;
    logic            quiet;
    $display("[%0t] random phase of %0d cycles", $time, length);
    clear_phase($urandom_range(1));
    drain_min     = 1;
    drain_max     = 400;
    seen_max      = 30;
    seen_late     = 1'b1;
    take_wait_max = 4;
    tick_hold     = 0;
    done          = 0;
    quiet         = 1'b0;
    while (done < length) begin
      // Quiet stretches leave the timer alone long enough to fire
      if (done % 100_000 == 0) begin
        quiet = $urandom_range(1);
      end
      // Change the levels now and then
      if ($urandom_range(999) < 2) begin
        level_enable = $urandom_range(9) != 0;
      end
      if ($urandom_range(999) < 2) begin
        level_timer_en = $urandom_range(3) != 0;
      end
      if ($urandom_range(9999) < 3) begin
        level_period = $urandom_range(2) == 0 ? PeriodMin : PeriodMin + $urandom_range(40_000);
      end
      tick_hold++;
      if (tick_hold >= 2 && $urandom_range(999) < (quiet ? 0 : 30)) begin
        level_tick = ~level_tick;
        tick_hold  = 0;
      end
      if (tick_hold >= 4 && $urandom_range(999) < 5) begin
        level_tick_en = ~level_tick_en;
      end
      if (!quiet && $urandom_range(9999) < 150) begin
        next_swap_cmd = 1'b1;
      end
      take_blocked = $urandom_range(99) < 5;
      step();
      done++;
    end
    level_tick = 1'b0;
    take_blocked = 1'b0;
    steps(4);
    settle();
  endtask

  // Reset with a swap in progress and one held
  task automatic test_reset_mid();
    $display("[%0t] reset in mid-swap", $time);
    level_enable = 1'b1;
    drain_min = 200;
    drain_max = 300;
    command();
    steps(20);
    command();
    steps(5);
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    #0.1;
    if (marker_req !== 1'b0 || held !== 1'b0 || swap_busy !== 1'b0 || epoch !== '0
        || draining !== 1'b0) begin
      fail("outputs not at reset values right after an asynchronous reset");
    end
    hit("reset in mid-swap");
    apply_reset();

    // A command in the first cycle after reset is held by the clear
    next_swap_cmd = 1'b1;
    clear_phase(1'b0);
  endtask

  // The timer at the upper limit of PERIOD
  task automatic test_period_max();
    longint unsigned start;
    $display("[%0t] timer at PERIOD %0d", $time, PeriodMax);
    clear_phase(1'b0);
    level_enable   = 1'b1;
    level_timer_en = 1'b1;
    level_period   = PeriodMax;
    command();
    settle();
    start = last_take;
    while (last_request_rise <= start) begin
      step();
    end
    $display("[%0t] timer marker requested %0d cycles after the marker that restarted it, PERIOD %0d",
             $time, last_request_rise - start, PeriodMax);
    if (last_request_rise - start != longint'(PeriodMax) + 1) begin
      fail($sformatf("timer request %0d cycles after the marker, expected PERIOD + 1 = %0d",
                     last_request_rise - start, PeriodMax + 1));
    end
    settle();
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) begin
      test = "random";
    end
    max_cycles = (test == "period_max") ? 20_200_000 : 4_000_000;
    $display("Epoch test %s: PERIOD %0d to %0d", test, PeriodMin, PeriodMax);
    cycles            = 0;
    errors            = 0;
    release_pending   = 1'b0;
    next_swap_cmd     = 1'b0;
    previous_marker_req = 1'b0;
    previous_period   = PeriodMin;
    markers           = 0;
    held_events       = 0;
    requests          = 0;
    last_take         = 0;
    last_request_rise = 0;
    drain_min         = 5;
    drain_max         = 60;
    seen_max          = 16;
    seen_late         = 1'b0;
    take_wait_max     = 3;
    apply_reset();

    case (test)
      "sources": test_sources();
      "held": begin
        test_held();
        test_reset_mid();
        test_held();
      end
      "period": test_period();
      "period_max": test_period_max();
      "random": begin
        test_random(600_000);
        test_reset_mid();
        test_random(300_000);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    report_hits("Cases reached");
    $display("%0d cycles, %0d requests, %0d markers, %0d held events", cycles, requests, markers,
             held_events);
    if (markers == 0) begin
      fail("no marker was taken");
    end
    finish_test(errors == 0, $sformatf("%0d errors", errors));
  end

  // Stop a hung run
  initial begin
    #1;
    repeat (max_cycles + 1000) @(posedge clk);
    $error("watchdog: simulation did not finish");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

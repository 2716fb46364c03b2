// Update engine unit test

module tb_tcms_update;
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned History = 8;
  localparam int unsigned CommitLatency = 2;
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned MaxFolds = 5;
  localparam longint unsigned Max = 64'(CounterMax);

  typedef enum int {
    KindIdle,
    KindUpdate,
    KindMarker
  } kind_e;

  // One slot's stage A input
  typedef struct {
    kind_e         kind;
    issue_t        issue;
    read_t         read;
    group_weight_t weight;
  } plan_t;

  // Expected outcome of one slot
  typedef struct {
    kind_e    kind;
    issue_t   issue;
    counter_t min;
    commit_t  commit;
  } record_t;

  `include "tb_tcms_common.svh"

  issue_t        [NumSlots-1:0] a_issue;
  read_t         [NumSlots-1:0] a_read;
  group_weight_t [NumSlots-1:0] a_group_weight;
  commit_t       [NumSlots-1:0] commit;
  result_t                      result;

  record_t                      ring             [History][NumSlots];
  plan_t                        reserved         [History][NumSlots];
  bit                           is_reserved      [History][NumSlots];
  int unsigned                  cycle;
  int unsigned                  last_marker;
  bit                           copy;
  int unsigned                  checked;
  int unsigned                  forwards_seen;
  int unsigned                  folds_seen;
  int unsigned                  saturations_seen;

  tcms_update u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .test_en_i       (1'b0),
      .a_issue_i       (a_issue),
      .a_read_i        (a_read),
      .a_group_weight_i(a_group_weight),
      .commit_o        (commit),
      .result_o        (result)
  );

  tcms_tb_watchdog #(.Cycles(WatchdogCycles)) u_watchdog (.clk_i(clk));

  // Reference arithmetic
  function automatic counter_t sat_add(longint unsigned base, longint unsigned weight);
    longint unsigned sum = base + weight;
    return (sum > Max) ? CounterMax : counter_t'(sum);
  endfunction

  function automatic counter_t max_of(counter_t a, counter_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned slot_of(logic [SlotWidth-1:0] slot);
    return (NumSlots > 1) ? int'(slot) : 0;
  endfunction

  // Build plans
  function automatic plan_t idle_plan();
    plan_t plan;
    plan.kind   = KindIdle;
    plan.issue  = '0;
    plan.read   = '0;
    plan.weight = '0;
    return plan;
  endfunction

  function automatic weight_t random_weight();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return weight_t'($urandom_range(3));
      2: return '1;
      3: return weight_t'($urandom_range(65535, 60000));
      default: return weight_t'($urandom);
    endcase
  endfunction

  function automatic counter_t random_base();
    case ($urandom_range(
        4
    ))
      0: return counter_t'($urandom_range(1000));
      1: return CounterMax;
      2: return CounterMax - counter_t'($urandom_range(400000));
      default: return counter_t'($urandom);
    endcase
  endfunction

  function automatic counter_t random_row(counter_t base, group_weight_t weight);
    longint unsigned offset;
    case ($urandom_range(
        6
    ))
      0: offset = 0;
      1: offset = 64'($urandom_range(2 * int'(weight) + 2));
      2: offset = (weight > 0) ? 64'(weight) - 1 : 0;
      3: offset = 64'(weight);
      4: offset = (64'd1 << DiffWidth) + 64'($urandom_range(int'(weight) + 1));
      5: offset = (64'd1 << DiffWidth) - 1;
      default: offset = 64'($urandom);
    endcase
    return sat_add(64'(base), offset);
  endfunction

  function automatic plan_t update_plan(weight_t weight);
    plan_t    plan;
    counter_t base;
    plan.kind         = KindUpdate;
    plan.issue        = '0;
    plan.issue.valid  = 1'b1;
    plan.issue.weight = weight;
    plan.issue.prefix = group_weight_t'(weight);
    plan.weight       = group_weight_t'(weight);
    base              = random_base();
    for (int r = 0; r < NumRows; r++) begin
      plan.issue.tuple[r]       = index_t'($urandom);
      plan.issue.way[r]         = way_t'($urandom);
      plan.issue.victim_word[r] = word_t'($urandom);
      case ($urandom_range(
          3
      ))
        0:       plan.issue.hit[r] = 1'b1;
        1:       plan.issue.alloc[r] = 1'b1;
        2: begin
          plan.issue.alloc[r]     = 1'b1;
          plan.issue.victim_wb[r] = 1'b1;
        end
        default: ;
      endcase
      plan.read.value[r]  = random_row(base, plan.weight);
      plan.read.victim[r] = counter_t'($urandom);
    end
    return plan;
  endfunction

  // Compute the expected commit of one slot from the sequential rule
  function automatic record_t expect_slot(plan_t plan);
    record_t         rec;
    counter_t        count     [NumRows];
    counter_t        base;
    counter_t        raised;
    longint unsigned min_value;
    rec.kind   = plan.kind;
    rec.issue  = plan.issue;
    rec.commit = '0;
    rec.min    = '0;
    if (plan.kind == KindMarker) begin
      rec.commit.marker = 1'b1;
      return rec;
    end
    if (plan.kind == KindIdle) begin
      return rec;
    end

    rec.commit.valid       = 1'b1;
    rec.commit.copy        = plan.issue.copy;
    rec.commit.fold        = plan.issue.fold;
    rec.commit.tuple       = plan.issue.tuple;
    rec.commit.hit         = plan.issue.hit;
    rec.commit.alloc       = plan.issue.alloc;
    rec.commit.victim_wb   = plan.issue.victim_wb;
    rec.commit.way         = plan.issue.way;
    rec.commit.victim_word = plan.issue.victim_word;
    rec.commit.victim      = plan.read.victim;

    // Take forwarded counters from the older records
    min_value              = Max;
    for (int r = 0; r < NumRows; r++) begin
      fwd_sel_t fwd = plan.issue.fwd[r];
      int unsigned distance;
      record_t source;
      case (fwd.stage)
        FwdC:    distance = 2;
        FwdH1:   distance = 3;
        FwdH2:   distance = 4;
        default: distance = 0;
      endcase
      if (distance == 0) begin
        count[r] = plan.read.value[r];
      end else begin
        source   = ring[(cycle-distance)%History][slot_of(fwd.slot)];
        count[r] = fwd.victim ? source.commit.victim[r] : source.commit.value[r];
      end
      if (64'(count[r]) < min_value) begin
        min_value = 64'(count[r]);
      end
    end
    rec.min = counter_t'(min_value);

    if (plan.issue.fold) begin
      record_t target;
      if (plan.issue.fold_dist == 0) begin
        target = ring[cycle%History][slot_of(plan.issue.fold_slot)];
      end else begin
        target = ring[(cycle-plan.issue.fold_dist)%History][slot_of(plan.issue.fold_slot)];
      end
      base                = target.min;
      rec.commit.estimate = sat_add(64'(base), 64'(plan.issue.prefix));
      return rec;
    end

    raised = sat_add(64'(rec.min), 64'(plan.weight));
    for (int r = 0; r < NumRows; r++) begin
      rec.commit.value[r]   = max_of(count[r], raised);
      rec.commit.changed[r] = rec.commit.value[r] != count[r];
    end
    rec.commit.estimate = sat_add(64'(rec.min), 64'(plan.issue.prefix));
    return rec;
  endfunction

  // Compare the commit and result of one slot
  task automatic check_slot(int unsigned slot, record_t rec);
    commit_t seen = commit[slot];
    commit_t want = rec.commit;
    string   what;
    what = $sformatf("cycle %0d slot %0d", cycle - CommitLatency, slot);
    if (seen.valid !== want.valid || seen.marker !== want.marker) begin
      $error("%s: valid/marker %b/%b, expected %b/%b", what, seen.valid, seen.marker, want.valid,
             want.marker);
      errors++;
      return;
    end
    if (result.valid[slot] !== want.valid) begin
      $error("%s: result valid %b, expected %b", what, result.valid[slot], want.valid);
      errors++;
    end
    if (slot == 0 && result.marker !== want.marker) begin
      $error("%s: result marker %b, expected %b", what, result.marker, want.marker);
      errors++;
    end
    if (!want.valid) begin
      return;
    end
    checked++;
    if (seen.estimate !== want.estimate || result.estimate[slot] !== want.estimate) begin
      $error("%s: estimate %0d (result %0d), expected %0d", what, seen.estimate,
             result.estimate[slot], want.estimate);
      errors++;
    end
    if (seen.copy !== want.copy || seen.fold !== want.fold || seen.tuple !== want.tuple
        || seen.hit !== want.hit || seen.alloc !== want.alloc
        || seen.victim_wb !== want.victim_wb || seen.way !== want.way
        || seen.victim_word !== want.victim_word || seen.victim !== want.victim) begin
      $error("%s: issue fields not carried to the commit", what);
      errors++;
    end
    if (want.fold) begin
      if (seen.changed !== '0) begin
        $error("%s: fold member marks rows changed %b", what, seen.changed);
        errors++;
      end
      return;
    end
    for (int r = 0; r < NumRows; r++) begin
      if (seen.value[r] !== want.value[r] || seen.changed[r] !== want.changed[r]) begin
        $error("%s row %0d: value %0d changed %b, expected %0d changed %b", what, r, seen.value[r],
               seen.changed[r], want.value[r], want.changed[r]);
        errors++;
      end
    end
  endtask

  // Drive one cycle of stage A and check the commit of two cycles before
  task automatic step(plan_t plans[NumSlots]);
    @(negedge clk);
    if (cycle >= CommitLatency) begin
      for (int s = 0; s < NumSlots; s++) begin
        check_slot(s, ring[(cycle-CommitLatency)%History][s]);
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      record_t rec;
      if (plans[s].kind == KindMarker) begin
        plans[s].issue        = '0;
        plans[s].issue.marker = 1'b1;
        last_marker           = cycle;
      end
      if (plans[s].kind == KindUpdate) begin
        plans[s].issue.copy = copy;
        if (plans[s].issue.fold) begin
          folds_seen++;
        end
        for (int r = 0; r < NumRows; r++) begin
          if (plans[s].issue.fwd[r].stage != FwdNone) begin
            forwards_seen++;
          end
        end
      end
      rec = expect_slot(plans[s]);
      if (rec.commit.valid && rec.commit.estimate == CounterMax) begin
        saturations_seen++;
      end
      ring[cycle%History][s] = rec;
      a_issue[s]             = plans[s].issue;
      a_read[s]              = plans[s].read;
      a_group_weight[s]      = plans[s].weight;
    end
    if (plans[0].kind == KindMarker) begin
      copy = !copy;
    end
    cycle++;
  endtask

  task automatic step_idle(int unsigned cycles);
    plan_t plans[NumSlots];
    for (int s = 0; s < NumSlots; s++) begin
      plans[s] = idle_plan();
    end
    repeat (cycles) step(plans);
  endtask

  // Plain updates without forwards or folds
  task automatic test_plain();
    plan_t plans[NumSlots];
    $display("[%0t] plain updates", $time);
    repeat (200) begin
      for (int s = 0; s < NumSlots; s++) begin
        plans[s] = ($urandom_range(3) == 0) ? idle_plan() : update_plan(random_weight());
      end
      step(plans);
    end
    step_idle(4);
  endtask

  // Counters and sums at the top of the range
  task automatic test_saturation();
    plan_t         plans  [NumSlots];
    group_weight_t weights[       4] = '{19'h7FFFF, 19'd393210, 19'd65535, 19'd1};
    $display("[%0t] saturation", $time);
    foreach (weights[w]) begin
      for (int pattern = 0; pattern < 6; pattern++) begin
        for (int s = 0; s < NumSlots; s++) begin
          plans[s]              = update_plan('1);
          plans[s].weight       = weights[w];
          plans[s].issue.prefix = weights[w];
          for (int r = 0; r < NumRows; r++) begin
            case (pattern)
              0: plans[s].read.value[r] = CounterMax;
              1: plans[s].read.value[r] = CounterMax - counter_t'(r);
              2: plans[s].read.value[r] = CounterMax - counter_t'(weights[w]) + counter_t'(r);
              3: plans[s].read.value[r] = CounterMax - counter_t'(weights[w]) - counter_t'(r);
              4: plans[s].read.value[r] = (r == 0) ? CounterMax - 32'h7FFFF : CounterMax;
              default:
              plans[s].read.value[r] = CounterMax -
                  counter_t'($urandom_range(2 * int'(weights[w])));
            endcase
          end
        end
        step(plans);
      end
    end
    step_idle(4);
  endtask

  // Row compare in 20 bits against group weights of up to 19 bits
  task automatic test_compare();
    plan_t           plans  [NumSlots];
    group_weight_t   weights[       5] = '{19'd0, 19'd1, 19'd16, 19'd393210, 19'h7FFFF};
    longint unsigned offsets[       8];
    $display("[%0t] 20-bit row compare", $time);
    foreach (weights[w]) begin
      offsets = '{
          0,
          64'(weights[w]) - 1,
          64'(weights[w]),
          64'(weights[w]) + 1,
          (64'd1 << DiffWidth) - 1,
          (64'd1 << DiffWidth),
          (64'd1 << DiffWidth) + 3,
          (64'd1 << 31) + 5
      };
      for (int first = 1; first < 8; first++) begin
        for (int s = 0; s < NumSlots; s++) begin
          counter_t base;
          plans[s]               = update_plan('0);
          plans[s].weight        = weights[w];
          plans[s].issue.prefix  = weights[w];
          base                   = counter_t'($urandom_range(1 << 30)) + counter_t'(s);
          plans[s].read.value[0] = base;
          for (int r = 1; r < NumRows; r++) begin
            plans[s].read.value[r] = counter_t'(64'(base) + offsets[(first+r+s)%8]);
          end
        end
        step(plans);
      end
    end
    step_idle(4);
  endtask

  // A fold group of the largest size in every slot arrangement
  task automatic run_group(int unsigned target_slot, int unsigned members, weight_t weight,
                           counter_t base);
    plan_t           plans        [NumSlots];
    plan_t           target;
    longint unsigned prefix;
    int unsigned     placed;
    int unsigned     member_weight[MaxFolds];
    group_weight_t   total;

    total = group_weight_t'(weight);
    for (int m = 0; m < MaxFolds; m++) begin
      member_weight[m] = (m % 2 == 0) ? int'(weight) : $urandom_range(65535);
      if (m < members) begin
        total += group_weight_t'(member_weight[m]);
      end
    end

    target        = update_plan(weight);
    target.weight = total;
    for (int r = 0; r < NumRows; r++) begin
      target.read.value[r] = sat_add(64'(base), 64'(r) * 7);
    end

    prefix = 64'(weight);
    placed = 0;
    for (int distance = 0; distance <= 2; distance++) begin
      for (int s = 0; s < NumSlots; s++) begin
        if (distance == 0 && s < target_slot) begin
          plans[s] = idle_plan();
        end else if (distance == 0 && s == target_slot) begin
          plans[s] = target;
        end else if (placed < members) begin
          plans[s]                 = update_plan(weight_t'(member_weight[placed]));
          plans[s].issue.fold      = 1'b1;
          plans[s].issue.fold_dist = 2'(distance);
          plans[s].issue.fold_slot = SlotWidth'(target_slot);
          plans[s].issue.tuple     = target.issue.tuple;
          plans[s].issue.hit       = '0;
          plans[s].issue.alloc     = '0;
          plans[s].issue.victim_wb = '0;
          prefix += 64'(member_weight[placed]);
          plans[s].issue.prefix = group_weight_t'(prefix);
          plans[s].weight       = group_weight_t'(member_weight[placed]);
          for (int r = 0; r < NumRows; r++) begin
            plans[s].read.value[r] = 'x;
          end
          placed++;
        end else begin
          plans[s] = idle_plan();
        end
      end
      step(plans);
    end
  endtask

  task automatic test_folds();
    $display("[%0t] fold groups and prefix estimates", $time);
    for (int target_slot = 0; target_slot < NumSlots; target_slot++) begin
      for (int members = 0; members <= MaxFolds; members++) begin
        run_group(target_slot, members, '1, counter_t'($urandom_range(100000)));
        run_group(target_slot, members, weight_t'($urandom_range(100)), 32'd1000);
        run_group(target_slot, members, '1, CounterMax - 32'd200000);
        run_group(target_slot, members, '1, CounterMax);
        step_idle($urandom_range(2));
      end
    end
    step_idle(4);
  endtask

  // Every distance, source slot, target slot and value or victim
  task automatic test_forwards();
    plan_t plans[NumSlots];
    $display("[%0t] forwards from C, H1 and H2", $time);
    for (int distance = 2; distance <= 4; distance++) begin
      for (int source = 0; source < NumSlots; source++) begin
        for (int sink = 0; sink < NumSlots; sink++) begin
          for (int victim = 0; victim < 2; victim++) begin
            int unsigned row = $urandom_range(NumRows - 1);
            for (int s = 0; s < NumSlots; s++) begin
              plans[s] = update_plan(random_weight());
            end
            plans[source].issue.alloc[row]     = 1'b1;
            plans[source].issue.hit[row]       = 1'b0;
            plans[source].issue.victim_wb[row] = victim[0];
            step(plans);
            for (int gap = 1; gap < distance; gap++) begin
              for (int s = 0; s < NumSlots; s++) begin
                plans[s] = ($urandom_range(1) == 0) ? idle_plan() : update_plan(random_weight());
              end
              step(plans);
            end
            for (int s = 0; s < NumSlots; s++) begin
              plans[s] = update_plan(random_weight());
            end
            plans[sink].issue.fwd[row].stage  = fwd_stage_e'(distance - 1);
            plans[sink].issue.fwd[row].slot   = SlotWidth'(source);
            plans[sink].issue.fwd[row].victim = victim[0];
            plans[sink].read.value[row]       = 'x;
            step(plans);
          end
        end
      end
    end
    step_idle(4);

    // One key every other cycle, each forwarding the last result in every row
    $display("[%0t] dependent chain at distance 2", $time);
    for (int s = 0; s < NumSlots; s++) begin
      plans[s] = idle_plan();
    end
    plans[0] = update_plan(16'd5);
    step(plans);
    plans[0] = idle_plan();
    step(plans);
    repeat (40) begin
      plans[0] = update_plan(random_weight());
      for (int r = 0; r < NumRows; r++) begin
        plans[0].issue.fwd[r].stage = FwdC;
        plans[0].read.value[r]      = 'x;
      end
      step(plans);
      plans[0] = idle_plan();
      step(plans);
    end
    step_idle(4);
  endtask

  // Markers pass to the result in slot 0
  task automatic test_markers();
    plan_t plans[NumSlots];
    $display("[%0t] markers", $time);
    repeat (20) begin
      for (int s = 0; s < NumSlots; s++) begin
        plans[s] = idle_plan();
      end
      plans[0].kind = KindMarker;
      step(plans);
      for (int s = 0; s < NumSlots; s++) begin
        plans[s] = update_plan(random_weight());
      end
      step(plans);
      repeat ($urandom_range(2)) step(plans);
    end
    step_idle(4);
  endtask

  // Pick a forward source for one row, or none
  function automatic fwd_sel_t random_forward(int unsigned row);
    fwd_sel_t    fwd = '0;
    int unsigned distance = $urandom_range(4, 2);
    int unsigned source = $urandom_range(NumSlots - 1);
    record_t     rec;
    if (cycle < distance || cycle - last_marker < distance + 1) begin
      return fwd;
    end
    rec = ring[(cycle-distance)%History][source];
    if (rec.kind != KindUpdate || rec.issue.fold || rec.issue.copy != copy) begin
      return fwd;
    end
    fwd.stage  = fwd_stage_e'(distance - 1);
    fwd.slot   = SlotWidth'(source);
    fwd.victim = rec.issue.victim_wb[row] && $urandom_range(1) == 0;
    return fwd;
  endfunction

  // Random mix of updates, forwards, fold groups and markers
  task automatic test_random();
    plan_t plans[NumSlots];
    $display("[%0t] random mix, %0d cycles", $time, RandomCycles);
    for (int i = 0; i < History; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        is_reserved[i][s] = 1'b0;
      end
    end
    for (int unsigned n = 0; n < RandomCycles; n++) begin
      bit pending = 1'b0;
      for (int d = 0; d <= 2; d++) begin
        for (int s = 0; s < NumSlots; s++) begin
          pending |= is_reserved[(cycle+d)%History][s];
        end
      end

      if (!pending && $urandom_range(60) == 0) begin
        for (int s = 0; s < NumSlots; s++) begin
          plans[s] = idle_plan();
        end
        plans[0].kind = KindMarker;
      end else begin
        for (int s = 0; s < NumSlots; s++) begin
          if (is_reserved[cycle%History][s]) begin
            plans[s]                      = reserved[cycle%History][s];
            is_reserved[cycle%History][s] = 1'b0;
          end else if ($urandom_range(4) == 0) begin
            plans[s] = idle_plan();
          end else begin
            plans[s] = update_plan(random_weight());
            for (int r = 0; r < NumRows; r++) begin
              if ($urandom_range(2) == 0) begin
                plans[s].issue.fwd[r] = random_forward(r);
                if (plans[s].issue.fwd[r].stage != FwdNone) begin
                  plans[s].read.value[r] = 'x;
                end
              end
            end

            // Plan members into later free slots of the window
            if ($urandom_range(3) == 0) begin
              longint unsigned prefix = 64'(plans[s].issue.weight);
              int unsigned     wanted = $urandom_range(MaxFolds, 1);
              int unsigned     placed = 0;
              for (int d = 0; d <= 2; d++) begin
                for (int m = 0; m < NumSlots; m++) begin
                  int unsigned at = (cycle + d) % History;
                  if ((d == 0 && m <= s) || placed >= wanted || is_reserved[at][m]
                      || $urandom_range(
                          3
                      ) == 0) begin
                    continue;
                  end
                  reserved[at][m]                 = update_plan(random_weight());
                  reserved[at][m].issue.fold      = 1'b1;
                  reserved[at][m].issue.fold_dist = 2'(d);
                  reserved[at][m].issue.fold_slot = SlotWidth'(s);
                  reserved[at][m].issue.tuple     = plans[s].issue.tuple;
                  reserved[at][m].issue.hit       = '0;
                  reserved[at][m].issue.alloc     = '0;
                  reserved[at][m].issue.victim_wb = '0;
                  prefix += 64'(reserved[at][m].issue.weight);
                  reserved[at][m].issue.prefix = group_weight_t'(prefix);
                  is_reserved[at][m]           = 1'b1;
                  placed++;
                end
              end
              plans[s].weight = group_weight_t'(prefix);
            end
          end
        end
      end
      step(plans);
      if (n % 1000 == 999) begin
        $display("[%0t] random mix: %0d cycles, %0d commits checked, %0d errors", $time, n + 1,
                 checked, errors);
      end
    end
    step_idle(6);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors           = 0;
    checked          = 0;
    cycle            = 0;
    last_marker      = 0;
    copy             = 1'b0;
    forwards_seen    = 0;
    folds_seen       = 0;
    saturations_seen = 0;
    for (int s = 0; s < NumSlots; s++) begin
      a_issue[s]        = '0;
      a_read[s]         = '0;
      a_group_weight[s] = '0;
    end

    $display("[%0t] reset", $time);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    step_idle(4);

    test_plain();
    test_saturation();
    test_compare();
    test_folds();
    test_forwards();
    test_markers();
    test_random();

    $display(
        "[%0t] %0d commits checked, %0d forwarded rows, %0d fold members, %0d saturated estimates",
        $time, checked, forwards_seen, folds_seen, saturations_seen);
    if (errors == 0 && checked > 0 && forwards_seen > 0 && folds_seen > 0 && saturations_seen > 0)
    begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $error("tb_tcms_update: %0d errors", errors);
    end
    $finish;
  end

endmodule

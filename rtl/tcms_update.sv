// Update engine

`include "tcms_assert.svh"

module tcms_update
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_en_i,
    // Stage A
    input  issue_t        [NumSlots-1:0] a_issue_i,
    input  read_t         [NumSlots-1:0] a_read_i,
    input  group_weight_t [NumSlots-1:0] a_group_weight_i,
    // Stage C
    output commit_t       [NumSlots-1:0] commit_o,
    output result_t                      result_o
);

  localparam int unsigned SumWidth = CounterWidth + 1;

  typedef logic [SumWidth-1:0] sum_t;
  typedef counter_t [NumRows-1:0] row_counters_t;

  // Registers between A and B
  typedef struct packed {
    issue_t              issue;
    group_weight_t       weight;
    counter_t            min;
    row_counters_t       count;
    diff_t [NumRows-1:0] diff;
    row_counters_t       victim;
  } b_stage_t;

  // Commit history kept as forward sources
  typedef struct packed {
    row_counters_t value;
    row_counters_t victim;
  } history_t;

  `TCMS_ASSERT_INIT(DiffWidthFits_A, DiffWidth < CounterWidth)

  // Stage A
  row_counters_t [NumSlots-1:0]              a_count;
  counter_t      [NumSlots-1:0]              a_min;
  diff_t         [NumSlots-1:0][NumRows-1:0] a_diff;
  b_stage_t      [NumSlots-1:0]              a_stage;

  // Stage B
  b_stage_t      [NumSlots-1:0]              b_stage;
  logic          [NumSlots-1:0]              b_en;
  logic          [NumSlots-1:0]              b_clk;
  logic          [NumSlots-1:0]              b_valid_q;
  logic          [NumSlots-1:0]              b_marker_q;
  counter_t      [NumSlots-1:0]              b_target_min;
  counter_t      [NumSlots-1:0]              b_base;
  counter_t      [NumSlots-1:0]              b_raised;
  counter_t      [NumSlots-1:0]              b_estimate;
  logic          [NumSlots-1:0][NumRows-1:0] b_raise;
  commit_t       [NumSlots-1:0]              b_commit;

  // Stage C and history
  commit_t       [NumSlots-1:0]              c_commit;
  logic          [NumSlots-1:0]              c_en;
  logic          [NumSlots-1:0]              c_clk;
  logic          [NumSlots-1:0]              c_valid_q;
  logic          [NumSlots-1:0]              c_marker_q;
  counter_t      [NumSlots-1:0]              c_min;
  history_t      [NumSlots-1:0]              c_history;
  history_t      [NumSlots-1:0]              h1_history;
  logic          [NumSlots-1:0]              h1_en;
  logic          [NumSlots-1:0]              h1_clk;
  logic          [NumSlots-1:0]              h2_clk;
  counter_t      [NumSlots-1:0]              h1_min;
  logic          [NumSlots-1:0]              h1_valid_q;
  history_t      [NumSlots-1:0]              h2_history;
  logic          [NumSlots-1:0]              h2_valid_q;

  function automatic int unsigned slot_index(logic [SlotWidth-1:0] slot);
    return (NumSlots > 1) ? int'(slot) : 0;
  endfunction

  function automatic counter_t sat_add(counter_t base, group_weight_t weight);
    sum_t sum;
    sum = sum_t'(base) + sum_t'(weight);
    return sum[CounterWidth] ? CounterMax : sum[CounterWidth-1:0];
  endfunction

  function automatic diff_t sat_diff(counter_t diff);
    return (|diff[CounterWidth-1:DiffWidth]) ? '1 : diff[DiffWidth-1:0];
  endfunction

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic     [NumRows-1:0][NumRows-1:0] less;
    counter_t [NumRows-1:0][NumRows-1:0] delta;
    logic     [NumRows-1:0]              min_sel;

    // Forward the youngest older result into each row
    always_comb begin
      for (int r = 0; r < NumRows; r++) begin
        fwd_sel_t fwd;
        int unsigned src;
        fwd = a_issue_i[s].fwd[r];
        src = slot_index(fwd.slot);
        case (fwd.stage)
          FwdC: a_count[s][r] = fwd.victim ? c_history[src].victim[r] : c_history[src].value[r];
          FwdH1: a_count[s][r] = fwd.victim ? h1_history[src].victim[r] : h1_history[src].value[r];
          FwdH2: a_count[s][r] = fwd.victim ? h2_history[src].victim[r] : h2_history[src].value[r];
          default: a_count[s][r] = a_read_i[s].value[r];
        endcase
      end
    end

    // Form every ordered difference, the borrows are the compares
    for (genvar i = 0; i < NumRows; i++) begin : g_minuend
      for (genvar j = 0; j < NumRows; j++) begin : g_subtrahend
        if (i == j) begin : g_same
          assign delta[i][j] = '0;
          assign less[i][j]  = 1'b0;
        end else begin : g_pair
          sum_t difference;
          assign difference  = sum_t'(a_count[s][i]) - sum_t'(a_count[s][j]);
          assign delta[i][j] = difference[CounterWidth-1:0];
          assign less[i][j]  = difference[CounterWidth];
        end
      end
    end

    // Select the minimum one-hot, lower rows win a tie
    always_comb begin
      for (int i = 0; i < NumRows; i++) begin
        min_sel[i] = 1'b1;
        for (int j = 0; j < NumRows; j++) begin
          if (j < i) begin
            min_sel[i] &= less[i][j];
          end else if (j > i) begin
            min_sel[i] &= !less[j][i];
          end
        end
      end
    end

    always_comb begin
      a_min[s] = '0;
      for (int i = 0; i < NumRows; i++) begin
        a_min[s] |= min_sel[i] ? a_count[s][i] : '0;
      end
    end

    // Take each row's saturated difference from the minimum
    always_comb begin
      for (int i = 0; i < NumRows; i++) begin
        a_diff[s][i] = '0;
        for (int j = 0; j < NumRows; j++) begin
          a_diff[s][i] |= min_sel[j] ? sat_diff(delta[i][j]) : '0;
        end
      end
    end

    // Register into B
    assign a_stage[s] = '{
            issue: a_issue_i[s],
            weight: a_group_weight_i[s],
            min: a_min[s],
            count: a_count[s],
            diff: a_diff[s],
            victim: a_read_i[s].victim
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        b_valid_q[s]  <= 1'b0;
        b_marker_q[s] <= 1'b0;
      end else begin
        b_valid_q[s]  <= a_issue_i[s].valid;
        b_marker_q[s] <= a_issue_i[s].marker;
      end
    end

    assign b_en[s] = a_issue_i[s].valid || a_issue_i[s].marker;

    tcms_clock_gate u_b_gate (
        .clk_i    (clk_i),
        .en_i     (b_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (b_clk[s])
    );

    tcms_pipe_reg #(
        .T(b_stage_t)
    ) u_b_stage (
        .clk_i(b_clk[s]),
        .en_i (b_en[s]),
        .d_i  (a_stage[s]),
        .q_o  (b_stage[s])
    );

    // Take the fold target's minimum from the stage it has reached
    always_comb begin
      int unsigned target;
      target = slot_index(b_stage[s].issue.fold_slot);
      case (b_stage[s].issue.fold_dist)
        2'd1:    b_target_min[s] = c_min[target];
        2'd2:    b_target_min[s] = h1_min[target];
        default: b_target_min[s] = b_stage[target].min;
      endcase
    end

    assign b_base[s] = b_stage[s].issue.fold ? b_target_min[s] : b_stage[s].min;
    assign b_raised[s] = sat_add(b_stage[s].min, b_stage[s].weight);
    assign b_estimate[s] = sat_add(b_base[s], b_stage[s].issue.prefix);

    // Raise the rows within W of the minimum
    always_comb begin
      for (int r = 0; r < NumRows; r++) begin
        b_raise[s][r] = b_stage[s].diff[r] < DiffWidth'(b_stage[s].weight);
      end
    end

    always_comb begin
      b_commit[s]             = '0;
      b_commit[s].valid       = b_valid_q[s];
      b_commit[s].marker      = b_marker_q[s];
      b_commit[s].copy        = b_stage[s].issue.copy;
      b_commit[s].fold        = b_stage[s].issue.fold;
      b_commit[s].tuple       = b_stage[s].issue.tuple;
      b_commit[s].hit         = b_stage[s].issue.hit;
      b_commit[s].alloc       = b_stage[s].issue.alloc;
      b_commit[s].victim_wb   = b_stage[s].issue.victim_wb;
      b_commit[s].way         = b_stage[s].issue.way;
      b_commit[s].victim_word = b_stage[s].issue.victim_word;
      b_commit[s].victim      = b_stage[s].victim;
      b_commit[s].estimate    = b_estimate[s];
      for (int r = 0; r < NumRows; r++) begin
        b_commit[s].value[r] = b_raise[s][r] ? b_raised[s] : b_stage[s].count[r];
        // A counter already at the maximum stays there, so its row is not written.
        b_commit[s].changed[r] = b_raise[s][r] && !b_stage[s].issue.fold
                                 && b_stage[s].count[r] != CounterMax;
      end
    end

    // Register into C
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        c_valid_q[s]  <= 1'b0;
        c_marker_q[s] <= 1'b0;
      end else begin
        c_valid_q[s]  <= b_valid_q[s];
        c_marker_q[s] <= b_marker_q[s];
      end
    end

    assign c_en[s] = b_valid_q[s] || b_marker_q[s];

    tcms_clock_gate u_c_gate (
        .clk_i    (clk_i),
        .en_i     (c_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (c_clk[s])
    );

    tcms_pipe_reg #(
        .T(commit_t)
    ) u_c_commit (
        .clk_i(c_clk[s]),
        .en_i (c_en[s]),
        .d_i  (b_commit[s]),
        .q_o  (c_commit[s])
    );

    tcms_pipe_reg #(
        .T(counter_t)
    ) u_c_min (
        .clk_i(c_clk[s]),
        .en_i (b_valid_q[s] && !b_stage[s].issue.fold),
        .d_i  (b_stage[s].min),
        .q_o  (c_min[s])
    );

    always_comb begin
      commit_o[s]        = c_commit[s];
      commit_o[s].valid  = c_valid_q[s];
      commit_o[s].marker = c_marker_q[s];
    end

    assign c_history[s] = '{value: c_commit[s].value, victim: c_commit[s].victim};

    // Keep two cycles of commit history
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        h1_valid_q[s] <= 1'b0;
        h2_valid_q[s] <= 1'b0;
      end else begin
        h1_valid_q[s] <= c_valid_q[s] && !c_commit[s].fold;
        h2_valid_q[s] <= h1_valid_q[s];
      end
    end

    assign h1_en[s] = c_valid_q[s] && !c_commit[s].fold;

    tcms_clock_gate u_h1_gate (
        .clk_i    (clk_i),
        .en_i     (h1_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (h1_clk[s])
    );

    tcms_pipe_reg #(
        .T(history_t)
    ) u_h1_history (
        .clk_i(h1_clk[s]),
        .en_i (h1_en[s]),
        .d_i  (c_history[s]),
        .q_o  (h1_history[s])
    );

    tcms_pipe_reg #(
        .T(counter_t)
    ) u_h1_min (
        .clk_i(h1_clk[s]),
        .en_i (h1_en[s]),
        .d_i  (c_min[s]),
        .q_o  (h1_min[s])
    );

    tcms_clock_gate u_h2_gate (
        .clk_i    (clk_i),
        .en_i     (h1_valid_q[s]),
        .test_en_i(test_en_i),
        .clk_o    (h2_clk[s])
    );

    tcms_pipe_reg #(
        .T(history_t)
    ) u_h2_history (
        .clk_i(h2_clk[s]),
        .en_i (h1_valid_q[s]),
        .d_i  (h1_history[s]),
        .q_o  (h2_history[s])
    );

    assign result_o.valid[s]    = c_valid_q[s];
    assign result_o.estimate[s] = c_commit[s].estimate;
  end

  assign result_o.marker = c_marker_q[0];

  // Forward sources hold a committed update of the same copy
  for (genvar s = 0; s < NumSlots; s++) begin : g_check
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      fwd_sel_t    fwd;
      int unsigned src;
      logic        forwards;

      assign fwd      = a_issue_i[s].fwd[r];
      assign src      = slot_index(fwd.slot);
      assign forwards = a_issue_i[s].valid && !a_issue_i[s].fold && fwd.stage != FwdNone;

      `TCMS_ASSERT(ForwardFromC_A,
                   forwards && fwd.stage == FwdC |-> c_valid_q[src] && !c_commit[src].fold
                                                     && c_commit[src].copy == a_issue_i[s].copy)
      `TCMS_ASSERT(ForwardFromH1_A, forwards && fwd.stage == FwdH1 |-> h1_valid_q[src])
      `TCMS_ASSERT(ForwardFromH2_A, forwards && fwd.stage == FwdH2 |-> h2_valid_q[src])
      `TCMS_ASSERT(ForwardVictimC_A,
                   forwards && fwd.stage == FwdC && fwd.victim |-> c_commit[src].victim_wb[r])
      `TCMS_ASSERT(ForwardValueKnown_A,
                   a_issue_i[s].valid && !a_issue_i[s].fold |-> !$isunknown(a_count[s][r]))
    end

    `TCMS_ASSERT(FoldTargetInC_A,
                 b_valid_q[s] && b_stage[s].issue.fold && b_stage[s].issue.fold_dist == 2'd1
                 |-> c_valid_q[slot_index(
                     b_stage[s].issue.fold_slot
                 )] && !c_commit[slot_index(
                     b_stage[s].issue.fold_slot
                 )].fold && c_commit[slot_index(
                     b_stage[s].issue.fold_slot
                 )].tuple == b_stage[s].issue.tuple)
    `TCMS_ASSERT(FoldTargetInH1_A,
                 b_valid_q[s] && b_stage[s].issue.fold && b_stage[s].issue.fold_dist == 2'd2
                 |-> h1_valid_q[slot_index(
                     b_stage[s].issue.fold_slot
                 )])
    `TCMS_ASSERT(FoldDistRange_A,
                 b_valid_q[s] && b_stage[s].issue.fold |-> b_stage[s].issue.fold_dist != 2'd3)
    `TCMS_ASSERT(EstimateKnown_A, c_valid_q[s] |-> !$isunknown(c_commit[s].estimate))
    `TCMS_ASSERT(MarkerNotValid_A, a_issue_i[s].marker |-> !a_issue_i[s].valid)
    if (s > 0) begin : g_upper
      `TCMS_ASSERT(MarkerSlotZero_A, !a_issue_i[s].marker)
      `TCMS_ASSERT(MarkerAlone_A, a_issue_i[0].marker |-> !a_issue_i[s].valid)
      `TCMS_ASSERT(FoldTargetSameCycle_A,
                   b_valid_q[s] && b_stage[s].issue.fold && b_stage[s].issue.fold_dist == 2'd0
                   |-> b_valid_q[slot_index(
                       b_stage[s].issue.fold_slot
                   )] && !b_stage[slot_index(
                       b_stage[s].issue.fold_slot
                   )].issue.fold && slot_index(
                       b_stage[s].issue.fold_slot
                   ) < s)
    end else begin : g_lowest
      `TCMS_ASSERT(FoldSameCycleOlder_A,
                   b_valid_q[s] && b_stage[s].issue.fold |-> b_stage[s].issue.fold_dist != 2'd0)
    end
  end

endmodule

// Formal harness of the update core

module tcms_core_formal
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::*;
#(
    parameter bit          CheckOrder    = 1'b1,
    parameter bit          CheckSwap     = 1'b1,
    parameter bit          CheckStorage  = 1'b1,
    parameter bit          CheckProgress = 1'b1,
    parameter bit          CheckReads    = 1'b1,
    parameter bit          AssumeLemmas  = 1'b1,
    // Covers that need more steps than the cover task of make ci takes
    parameter bit          DeepCovers    = 1'b0,
    parameter int unsigned WeightBits    = WeightWidth,
    // Updates and markers pushed in the whole run
    parameter int unsigned UpdateLimit   = 32'hffff_ffff,
    parameter int unsigned MarkerLimit   = 32'hffff_ffff
) (
    input logic                     clk_i,
    // Free stimulus, constrained below
    input hash_beat_t               beat_i,
    input logic       [SlotWidth:0] credit_return_i,
    input drain_rd_t                drain_rd_i,
    input drain_wr_t                drain_wr_i,
    input logic                     touch_clr_i,
    input row_t                     touch_clr_row_i,
    input region_t                  touch_clr_region_i
);

  localparam int unsigned Copies = 2;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned IqFreeWidth = $clog2(IssueQueueDepth + 1);

  // The oldest update or marker must leave within twice the eight cycles that a lone update
  // takes from push to result. The flush takes one cycle per way and one to signal.
  localparam int unsigned ProgressLimit = 16;
  localparam int unsigned FlushLimit = CacheWays + 1;

  typedef logic [TagWidth-1:0] tag_t;

  // Core ports
  logic                                                rst_n;
  logic       [    IqFreeWidth-1:0]                    iq_free;
  result_t                                             result;
  logic                                                active_copy;
  logic                                                flush_done;
  counter_t   [CountersPerBeat-1:0][              1:0] drain_rdata;
  logic       [        NumRows-1:0][RegionsPerRow-1:0] touched;
  logic                                                clearing;
  logic       [        SlotWidth:0]                    folds;
  logic                                                idle;

  // Model outputs
  logic       [       NumSlots-1:0]                    slot_used;
  logic       [       NumSlots-1:0]                    slot_present;
  logic       [       NumSlots-1:0]                    slot_marker;
  tag_t       [       NumSlots-1:0]                    slot_tag;
  counter_t   [       NumSlots-1:0]                    slot_value;
  logic       [       NumSlots-1:0]                    a_used;
  counter_t   [       NumSlots-1:0][      NumRows-1:0] a_old;
  tag_t                                                result_tag;
  logic       [               31:0]                    returned;
  logic                                                model_copy;
  logic       [               31:0]                    pending;
  logic       [               31:0]                    flush_owed;
  logic       [               31:0]                    held;
  logic                                                drain_check;
  counter_t   [CountersPerBeat-1:0][              1:0] drain_expect;
  logic       [               31:0]                    head_age;
  logic       [               31:0]                    flush_age;
  logic                                                model_overflow;

  hash_beat_t                                          beat;
  logic       [               31:0]                    push_count;
  logic       [               31:0]                    updates_q;
  logic       [               31:0]                    markers_q;

  // Hold reset in the first cycle only. Every other register of the core starts unconstrained.
  logic                                                started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  tcms_core u_core (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .test_en_i         (1'b0),
      .beat_i            (beat),
      .iq_free_o         (iq_free),
      .result_o          (result),
      .credit_return_i   (credit_return_i),
      .active_copy_o     (active_copy),
      .flush_done_o      (flush_done),
      .drain_rd_i        (drain_rd_i),
      .drain_rdata_o     (drain_rdata),
      .drain_wr_i        (drain_wr_i),
      .touched_o         (touched),
      .touch_clr_i       (touch_clr_i),
      .touch_clr_row_i   (touch_clr_row_i),
      .touch_clr_region_i(touch_clr_region_i),
      .clearing_o        (clearing),
      .folds_o           (folds),
      .idle_o            (idle)
  );

  tcms_core_ref #(
      .TagWidth(TagWidth)
  ) u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .beat_i         (beat),
      .result_marker_i(result.marker),
      .result_valid_i (result.valid),
      .a_used_i       (a_used),
      .credit_return_i(credit_return_i),
      .flush_done_i   (flush_done),
      .clearing_i     (clearing),
      .drain_rd_i     (drain_rd_i),
      .drain_wr_i     (drain_wr_i),
      .slot_used_o    (slot_used),
      .slot_present_o (slot_present),
      .slot_marker_o  (slot_marker),
      .slot_tag_o     (slot_tag),
      .slot_value_o   (slot_value),
      .a_old_o        (a_old),
      .result_tag_o   (result_tag),
      .returned_o     (returned),
      .copy_o         (model_copy),
      .pending_o      (pending),
      .flush_owed_o   (flush_owed),
      .held_o         (held),
      .drain_check_o  (drain_check),
      .drain_expect_o (drain_expect),
      .head_age_o     (head_age),
      .flush_age_o    (flush_age),
      .overflow_o     (model_overflow)
  );

  for (genvar s = 0; s < NumSlots; s++) begin : g_a_used
    assign a_used[s] = u_core.a_issue[s].valid || u_core.a_issue[s].marker;
  end

  // Push nothing in reset, no update beside a marker, and weights of WeightBits bits. Doing this
  // in logic rather than by assumptions keeps the upper weight bits constant for the solver.
  always_comb begin
    beat        = beat_i;
    beat.marker = rst_n && beat_i.marker;
    beat.valid  = (rst_n && !beat_i.marker) ? beat_i.valid : '0;
    for (int l = 0; l < NumLanes; l++) begin
      beat.weight[l] = weight_t'(beat_i.weight[l][WeightBits-1:0]);
    end
  end

  assign push_count = beat.marker ? 32'd1 : 32'($countones(beat.valid));

  PushWithinFree_M :
  assume property (@(posedge clk_i) push_count <= 32'(iq_free));

  // Count the updates and markers against their bounds
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      updates_q <= '0;
      markers_q <= '0;
    end else if (beat.marker) begin
      markers_q <= markers_q + 1;
    end else begin
      updates_q <= updates_q + push_count;
    end
  end

  UpdateLimit_M :
  assume property (@(posedge clk_i)
      beat.marker || 33'(updates_q) + 33'(push_count) <= 33'(UpdateLimit));
  MarkerLimit_M :
  assume property (@(posedge clk_i) !beat.marker || markers_q < MarkerLimit);

  // Return only credits of results already seen
  CreditReturn_M :
  assume property (@(posedge clk_i)
      32'(credit_return_i) <= NumSlots && 32'(credit_return_i) <= held);

  // Drain the shadow copy only after the flush of every pushed marker
  DrainAfterFlush_M :
  assume property (@(posedge clk_i)
      !(drain_rd_i.valid || drain_wr_i.valid) || (rst_n && !clearing && pending == '0));
  DrainReadRange_M :
  assume property (@(posedge clk_i)
      !drain_rd_i.valid || (32'(drain_rd_i.row) < NumRows
                            && 32'(drain_rd_i.group) < BankGroups
                            && 32'(drain_rd_i.pair) < PairWords));
  DrainWriteRange_M :
  assume property (@(posedge clk_i)
      !drain_wr_i.valid || (32'(drain_wr_i.row) < NumRows
                            && 32'(drain_wr_i.group) < BankGroups
                            && 32'(drain_wr_i.pair) < PairWords));
  DrainNoSameWord_M :
  assume property (@(posedge clk_i)
      !(drain_rd_i.valid && drain_wr_i.valid && drain_rd_i.row == drain_wr_i.row
        && drain_rd_i.group == drain_wr_i.group && drain_rd_i.pair == drain_wr_i.pair));
  TouchClearRange_M :
  assume property (@(posedge clk_i)
      !touch_clr_i || (32'(touch_clr_row_i) < NumRows
                       && 32'(touch_clr_region_i) < RegionsPerRow));

  // Results equal the sequential model, in acceptance order, and credits stay in range
  if (CheckOrder) begin : g_order
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      ResultHasPush_A :
      assert property (@(posedge clk_i) !rst_n || !slot_used[s] || slot_present[s]);
      ResultKind_A :
      assert property (@(posedge clk_i)
          !rst_n || !slot_used[s] || slot_marker[s] == (s == 0 && result.marker));
      EstimateMatches_A :
      assert property (@(posedge clk_i)
          !rst_n || !result.valid[s] || result.estimate[s] == slot_value[s]);
    end
    // Every update that does not fold sees, after forwarding, the counters of the sequential
    // model. The property is assumed up to two steps back, so that the solver takes the values
    // of older updates from it. That is sound for a bounded proof, because a first failure is
    // still found with the property holding before it. Registered only once, the assumption
    // masked a planted fault, because it then reached the step being checked.
    logic [NumSlots-1:0][NumRows-1:0] read_matches;
    logic                             read_matched_q = 1'b1;
    logic                             read_matched_past_q = 1'b1;

    for (genvar s = 0; s < NumSlots; s++) begin : g_read
      for (genvar r = 0; r < NumRows; r++) begin : g_row
        assign read_matches[s][r] = !rst_n || !(u_core.a_issue[s].valid && !u_core.a_issue[s].fold)
                                    || u_core.u_update.a_count[s][r] == a_old[s][r];
        if (CheckReads) begin : g_check
          ReadMatches_A :
          assert property (@(posedge clk_i) read_matches[s][r]);
        end
      end
    end

    if (CheckReads && AssumeLemmas) begin : g_lemma
      always_ff @(posedge clk_i) begin
        read_matched_q      <= &read_matches;
        read_matched_past_q <= read_matched_q;
      end

      ReadMatchedBefore_M :
      assume property (@(posedge clk_i) read_matched_past_q);
    end

    ResultMarkerAlone_A :
    assert property (@(posedge clk_i) !rst_n || !result.marker || result.valid == '0);
    ModelRoom_A :
    assert property (@(posedge clk_i) !rst_n || !model_overflow);
    CreditBound_A :
    assert property (@(posedge clk_i)
        !rst_n || (32'(u_core.u_scoreboard.credit_q) + 32'(credit_return_i)
                   >= 32'(u_core.u_scoreboard.issued)
                   && 32'(u_core.u_scoreboard.credit_q) <= ReportFifoDepth));
  end

  // Nothing lost or doubled across a swap, and the drain never meets a write
  if (CheckSwap) begin : g_swap
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      ResultEpoch_A :
      assert property (@(posedge clk_i) !rst_n || !slot_used[s] || slot_tag[s] == result_tag);
    end
    EpochCount_A :
    assert property (@(posedge clk_i)
        !rst_n || !result.marker || slot_value[0] == counter_t'(returned));
    ActiveCopy_A :
    assert property (@(posedge clk_i) !rst_n || pending != '0 || active_copy == model_copy);
    FlushDoneOwed_A :
    assert property (@(posedge clk_i) !rst_n || !flush_done || flush_owed != '0);
    DrainMatches_A :
    assert property (@(posedge clk_i) !rst_n || !drain_check || drain_rdata == drain_expect);

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      for (genvar b = 0; b < BanksPerRow; b++) begin : g_bank
        for (genvar k = 0; k < Copies; k++) begin : g_copy
          DrainReadNotWritten_A :
          assert property (@(posedge clk_i)
              !rst_n || !(u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.drain_read[k]
                          && u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.we[k]
                          && u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.waddr[k]
                             == u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.raddr[k]));
        end
      end
    end
  end

  // Update reads never meet a write of their pair word, and the queue stays in range
  if (CheckStorage) begin : g_storage
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      for (genvar b = 0; b < BanksPerRow; b++) begin : g_bank
        for (genvar k = 0; k < Copies; k++) begin : g_copy
          UpdateReadNotWritten_A :
          assert property (@(posedge clk_i)
              !rst_n || !(u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.update_read[k]
                          && u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.we[k]
                          && u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.waddr[k]
                             == u_core.u_bank_ctrl.g_row[r].g_bank[b].u_bank.raddr[k]));
        end
      end
    end

    QueueNoOverflow_A :
    assert property (@(posedge clk_i)
        !rst_n || 32'(u_core.u_scoreboard.push[0]) + 32'(u_core.u_scoreboard.push[1])
                  <= 32'(u_core.u_scoreboard.queue_free));
    QueueCount_A :
    assert property (@(posedge clk_i)
        !rst_n || 32'(u_core.u_scoreboard.queue_count) + 32'(u_core.u_scoreboard.queue_free)
                  == IssueQueueDepth);
    WindowBound_A :
    assert property (@(posedge clk_i)
        !rst_n || 32'(u_core.u_scoreboard.window_count_q) <= WindowDepth);
  end

  // The oldest entry and the flush make progress
  if (CheckProgress) begin : g_progress
    ResultProgress_A :
    assert property (@(posedge clk_i) !rst_n || head_age <= ProgressLimit);
    FlushProgress_A :
    assert property (@(posedge clk_i) !rst_n || flush_age <= FlushLimit);
  end

  // Collect the paths that the covers look for
  logic fold_seen;
  logic forward_h2_seen;
  logic victim_forward_seen;
  logic hit_seen;
  logic bypass_seen;
  logic victim_seen;
  logic flush_write_seen;
  logic pair_clash_seen;
  logic victim_h2_seen;
  logic marker_in_flight_seen;
  logic fold_chain_seen;
  logic saturated_seen;

  always_comb begin
    fold_seen           = folds != '0;
    forward_h2_seen     = 1'b0;
    victim_forward_seen = 1'b0;
    hit_seen            = 1'b0;
    bypass_seen         = 1'b0;
    victim_seen         = 1'b0;
    flush_write_seen    = 1'b0;
    pair_clash_seen     = 1'b0;
    victim_h2_seen      = 1'b0;
    fold_chain_seen     = 1'b0;
    saturated_seen      = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int r = 0; r < NumRows; r++) begin
        if (u_core.issue[s].valid && !u_core.issue[s].fold) begin
          forward_h2_seen |= u_core.issue[s].fwd[r].stage == FwdH2;
          victim_forward_seen |= u_core.issue[s].fwd[r].stage != FwdNone
                                 && u_core.issue[s].fwd[r].victim;
          hit_seen |= u_core.issue[s].hit[r];
          bypass_seen |= !u_core.issue[s].hit[r] && !u_core.issue[s].alloc[r];
        end
        victim_seen |= u_core.commit[s].valid && u_core.commit[s].victim_wb[r];
        victim_h2_seen |= u_core.issue[s].valid && !u_core.issue[s].fold
                          && u_core.issue[s].fwd[r].stage == FwdH2 && u_core.issue[s].fwd[r].victim;
      end
      pair_clash_seen |= u_core.u_scoreboard.u_issue.wait_write[s]
                         && u_core.u_scoreboard.u_issue.match_valid_i[s]
                         && !u_core.u_scoreboard.u_issue.head_i[s].marker;
      saturated_seen |= result.valid[s] && result.estimate[s] == CounterMax;

      // Two folds of one group pass stage A together or one after the other
      if (u_core.a_issue[s].valid && u_core.a_issue[s].fold) begin
        for (int t = 0; t < NumSlots; t++) begin
          fold_chain_seen |= t < s && u_core.a_issue[t].valid && u_core.a_issue[t].fold
                             && u_core.a_issue[t].tuple == u_core.a_issue[s].tuple;
          fold_chain_seen |= u_core.u_update.b_valid_q[t] && u_core.u_update.b_stage[t].issue.fold
                             && u_core.u_update.b_stage[t].issue.tuple == u_core.a_issue[s].tuple;
        end
      end
    end
    marker_in_flight_seen = u_core.a_issue[0].marker
                            && (u_core.u_update.b_valid_q != '0 || u_core.u_update.c_valid_q != '0);
    for (int r = 0; r < NumRows; r++) begin
      for (int b = 0; b < BanksPerRow; b++) begin
        flush_write_seen |= u_core.flush[r][b].valid;
      end
    end
  end

  Fold_C :
  cover property (@(posedge clk_i) rst_n && fold_seen);
  ForwardH2_C :
  cover property (@(posedge clk_i) rst_n && forward_h2_seen);
  VictimForward_C :
  cover property (@(posedge clk_i) rst_n && victim_forward_seen);
  Hit_C :
  cover property (@(posedge clk_i) rst_n && hit_seen);
  Bypass_C :
  cover property (@(posedge clk_i) rst_n && bypass_seen);
  VictimWriteBack_C :
  cover property (@(posedge clk_i) rst_n && victim_seen);
  FlushWrite_C :
  cover property (@(posedge clk_i) rst_n && flush_write_seen);
  TwoResults_C :
  cover property (@(posedge clk_i) rst_n && result.valid == '1);
  NewEpochResult_C :
  cover property (@(posedge clk_i) rst_n && result.valid[0] && result_tag != '0);
  PairClash_C :
  cover property (@(posedge clk_i) rst_n && pair_clash_seen);
  MarkerInFlight_C :
  cover property (@(posedge clk_i) rst_n && marker_in_flight_seen);
  FoldChain_C :
  cover property (@(posedge clk_i) rst_n && fold_chain_seen);
  if (DeepCovers) begin : g_deep_cover
    VictimForwardH2_C :
    cover property (@(posedge clk_i) rst_n && victim_h2_seen);
    Saturated_C :
    cover property (@(posedge clk_i) rst_n && saturated_seen);
  end

  DrainAfterSwap_C :
  cover property (@(posedge clk_i) rst_n && drain_check && result_tag != '0 && drain_expect != '0);

endmodule

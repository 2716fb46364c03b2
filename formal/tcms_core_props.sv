// Update core properties for simulation

`include "tcms_assert.svh"

module tcms_core_props
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input hash_beat_t                                    beat_i,
    input result_t                                       result_i,
    input logic       [        SlotWidth:0]              credit_return_i,
    input logic                                          active_copy_i,
    input logic                                          flush_done_i,
    input drain_rd_t                                     drain_rd_i,
    input counter_t   [CountersPerBeat-1:0][        1:0] drain_rdata_i,
    input drain_wr_t                                     drain_wr_i,
    input logic                                          clearing_i,
    // Stage A of the update engine
    input issue_t     [       NumSlots-1:0]              a_issue_i,
    input counter_t   [       NumSlots-1:0][NumRows-1:0] a_count_i
);

  localparam int unsigned TagWidth = 32;

  // The oldest update or marker must leave within twice the eight cycles that a lone update
  // takes from push to result. The flush takes one cycle per way and one to signal.
  localparam int unsigned ProgressLimit = 16;
  localparam int unsigned FlushLimit = CacheWays + 1;

  typedef logic [TagWidth-1:0] tag_t;

  logic     [       NumSlots-1:0]              slot_used;
  logic     [       NumSlots-1:0]              slot_present;
  logic     [       NumSlots-1:0]              slot_marker;
  tag_t     [       NumSlots-1:0]              slot_tag;
  counter_t [       NumSlots-1:0]              slot_value;
  logic     [       NumSlots-1:0]              a_used;
  counter_t [       NumSlots-1:0][NumRows-1:0] a_old;
  tag_t                                        result_tag;
  logic     [               31:0]              returned;
  logic                                        model_copy;
  logic     [               31:0]              pending;
  logic     [               31:0]              flush_owed;
  logic     [               31:0]              held;
  logic                                        drain_check;
  counter_t [CountersPerBeat-1:0][        1:0] drain_expect;
  logic     [               31:0]              head_age;
  logic     [               31:0]              flush_age;
  logic                                        model_overflow;
  logic                                        drain_same_word;

  tcms_core_ref #(
      .TagWidth(TagWidth)
  ) u_ref (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_i         (beat_i),
      .result_marker_i(result_i.marker),
      .result_valid_i (result_i.valid),
      .a_used_i       (a_used),
      .credit_return_i(credit_return_i),
      .flush_done_i   (flush_done_i),
      .clearing_i     (clearing_i),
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
    assign a_used[s] = a_issue_i[s].valid || a_issue_i[s].marker;
  end

  // Caller rules, assumed by the formal harness
  assign drain_same_word = drain_rd_i.row == drain_wr_i.row && drain_rd_i.group == drain_wr_i.group
                           && drain_rd_i.pair == drain_wr_i.pair;

  `TCMS_ASSERT(CreditReturn_A, 32'(credit_return_i) <= NumSlots && 32'(credit_return_i) <= held)
  `TCMS_ASSERT(DrainAfterFlush_A,
               drain_rd_i.valid || drain_wr_i.valid |-> !clearing_i && pending == '0)
  `TCMS_ASSERT(DrainNoSameWord_A, drain_rd_i.valid && drain_wr_i.valid |-> !drain_same_word)

  // Results equal the sequential model, in acceptance order
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    `TCMS_ASSERT(ResultHasPush_A, slot_used[s] |-> slot_present[s])
    `TCMS_ASSERT(ResultKind_A, slot_used[s] |-> slot_marker[s] == (s == 0 && result_i.marker))
    `TCMS_ASSERT(EstimateMatches_A, result_i.valid[s] |-> result_i.estimate[s] == slot_value[s])
    `TCMS_ASSERT(ResultEpoch_A, slot_used[s] |-> slot_tag[s] == result_tag)
  end
  // Counters seen at stage A, after forwarding
  for (genvar s = 0; s < NumSlots; s++) begin : g_read
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      `TCMS_ASSERT(ReadMatches_A,
                   a_issue_i[s].valid && !a_issue_i[s].fold |-> a_count_i[s][r] == a_old[s][r])
    end
  end
  `TCMS_ASSERT(ResultMarkerAlone_A, result_i.marker |-> result_i.valid == '0)
  `TCMS_ASSERT(ModelRoom_A, !model_overflow)

  // Nothing lost or doubled across a swap
  `TCMS_ASSERT(EpochCount_A, result_i.marker |-> slot_value[0] == counter_t'(returned))
  `TCMS_ASSERT(ActiveCopy_A, pending == '0 |-> active_copy_i == model_copy)
  `TCMS_ASSERT(FlushDoneOwed_A, flush_done_i |-> flush_owed != '0)
  `TCMS_ASSERT(DrainMatches_A, drain_check |-> drain_rdata_i == drain_expect)

  // Progress of the oldest entry and of the flush
  `TCMS_ASSERT(ResultProgress_A, head_age <= ProgressLimit)
  `TCMS_ASSERT(FlushProgress_A, flush_age <= FlushLimit)

endmodule

// Attach the checkers to every instance
bind tcms_core tcms_core_props u_core_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .beat_i         (beat_i),
    .result_i       (result_o),
    .credit_return_i(credit_return_i),
    .active_copy_i  (active_copy_o),
    .flush_done_i   (flush_done_o),
    .drain_rd_i     (drain_rd_i),
    .drain_rdata_i  (drain_rdata_o),
    .drain_wr_i     (drain_wr_i),
    .clearing_i     (clearing_o),
    .a_issue_i      (a_issue),
    .a_count_i      (u_update.a_count)
);

bind tcms_bank tcms_bank_props u_bank_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .update_read_i(update_read),
    .drain_read_i (drain_read),
    .we_i         (we),
    .raddr_i      (raddr),
    .waddr_i      (waddr)
);

bind tcms_scoreboard tcms_scoreboard_props u_scoreboard_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .push_i         (push),
    .queue_free_i   (queue_free),
    .queue_count_i  (queue_count),
    .window_count_i (window_count_q),
    .credit_i       (credit_q),
    .credit_return_i(credit_return_i),
    .issued_i       (issued)
);

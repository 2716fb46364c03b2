// Update core

`include "tcms_assert.svh"

module tcms_core
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          test_en_i,
    // Issue queue
    input  hash_beat_t                                                    beat_i,
    output logic       [$clog2(IssueQueueDepth+1)-1:0]                    iq_free_o,
    // Results in acceptance order
    output result_t                                                       result_o,
    input  logic       [                  SlotWidth:0]                    credit_return_i,
    // Epochs
    output logic                                                          active_copy_o,
    output logic                                                          flush_done_o,
    // Drain port on the shadow copy
    input  drain_rd_t                                                     drain_rd_i,
    output counter_t   [          CountersPerBeat-1:0][              1:0] drain_rdata_o,
    input  drain_wr_t                                                     drain_wr_i,
    output logic       [                  NumRows-1:0][RegionsPerRow-1:0] touched_o,
    input  logic                                                          touch_clr_i,
    input  row_t                                                          touch_clr_row_i,
    input  region_t                                                       touch_clr_region_i,
    // Status
    output logic                                                          clearing_o,
    output logic       [                  SlotWidth:0]                    folds_o,
    output logic                                                          idle_o
);

  issue_t        [NumSlots-1:0]                  issue;
  issue_t        [NumSlots-1:0]                  a_issue;
  read_t         [NumSlots-1:0]                  a_read;
  group_weight_t [NumSlots-1:0]                  a_group_weight;
  commit_t       [NumSlots-1:0]                  commit;
  flush_wb_t     [ NumRows-1:0][BanksPerRow-1:0] flush;
  logic                                          active_copy;
  logic                                          clearing;
  logic                                          scoreboard_idle;
  logic                                          commit_busy;

  tcms_scoreboard u_scoreboard (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .beat_i          (beat_i),
      .iq_free_o       (iq_free_o),
      .issue_o         (issue),
      .a_group_weight_o(a_group_weight),
      .commit_i        (commit),
      .flush_o         (flush),
      .active_copy_o   (active_copy),
      .flush_done_o    (flush_done_o),
      .credit_return_i (credit_return_i),
      .clearing_i      (clearing),
      .folds_o         (folds_o),
      .idle_o          (scoreboard_idle)
  );

  tcms_bank_ctrl u_bank_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .test_en_i         (test_en_i),
      .issue_i           (issue),
      .a_issue_o         (a_issue),
      .a_read_o          (a_read),
      .commit_i          (commit),
      .flush_i           (flush),
      .active_copy_i     (active_copy),
      .drain_rd_i        (drain_rd_i),
      .drain_rdata_o     (drain_rdata_o),
      .drain_wr_i        (drain_wr_i),
      .touched_o         (touched_o),
      .touch_clr_i       (touch_clr_i),
      .touch_clr_row_i   (touch_clr_row_i),
      .touch_clr_region_i(touch_clr_region_i),
      .clearing_o        (clearing)
  );

  tcms_update u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .a_issue_i       (a_issue),
      .a_read_i        (a_read),
      .a_group_weight_i(a_group_weight),
      .commit_o        (commit),
      .result_o        (result_o)
  );

  assign active_copy_o = active_copy;
  assign clearing_o    = clearing;

  // Count the commit stage as in flight, the scoreboard releases its record before C
  always_comb begin
    commit_busy = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      commit_busy |= commit[s].valid || commit[s].marker;
    end
  end

  assign idle_o = scoreboard_idle && !clearing && !commit_busy;

  // Caller respects the free count
  `TCMS_ASSERT(PushWithinFree_A, beat_i.marker || (|beat_i.valid) |-> 32'($countones(beat_i.valid)
                                 ) + 32'(beat_i.marker) <= 32'(iq_free_o))
  `TCMS_ASSERT(MarkerBeatEmpty_A, beat_i.marker |-> beat_i.valid == '0)

endmodule

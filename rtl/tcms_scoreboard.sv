// Hazard scoreboard

`include "tcms_assert.svh"

module tcms_scoreboard
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           test_en_i,
    // Issue queue
    input  hash_beat_t                                                     beat_i,
    output logic          [$clog2(IssueQueueDepth+1)-1:0]                  iq_free_o,
    // Issue at R1 and group weights at A
    output issue_t        [                 NumSlots-1:0]                  issue_o,
    output group_weight_t [                 NumSlots-1:0]                  a_group_weight_o,
    // Commit at C
    input  commit_t       [                 NumSlots-1:0]                  commit_i,
    // Flush and epoch
    output flush_wb_t     [                  NumRows-1:0][BanksPerRow-1:0] flush_o,
    output logic                                                           active_copy_o,
    output logic                                                           flush_done_o,
    // Report credits
    input  logic          [                  SlotWidth:0]                  credit_return_i,
    // Status
    input  logic                                                           clearing_i,
    output logic          [                  SlotWidth:0]                  folds_o,
    output logic                                                           idle_o
);

  localparam int unsigned QueueCountWidth = $clog2(IssueQueueDepth) + 1;
  localparam int unsigned SourceDepth = WindowDepth + NumSlots;
  localparam int unsigned WriteDistance = 4;

  typedef logic [QueueCountWidth-1:0] queue_count_t;

  // Issue queue
  iq_entry_t     [      NumLanes-1:0]               lane_entry;
  logic          [               1:0]               push;
  iq_entry_t                                        push_data       [2];
  logic          [               1:0]               pop;
  iq_entry_t                                        head_data       [2];
  logic          [               1:0]               head_valid;
  queue_count_t                                     queue_count;
  queue_count_t                                     queue_free;

  // Lookahead window
  iq_entry_t     [   WindowDepth-1:0]               window_q;
  iq_entry_t     [   WindowDepth-1:0]               window_d;
  logic          [   WindowDepth-1:0]               window_en;
  iq_entry_t     [   SourceDepth-1:0]               source;
  tuple_banks_t  [   WindowDepth-1:0]               window_bank_q;
  tuple_banks_t  [   WindowDepth-1:0]               window_bank_d;
  tuple_banks_t  [   SourceDepth-1:0]               source_bank;
  tuple_banks_t  [               1:0]               head_bank;
  tuple_banks_t  [LookaheadDepth-1:0]               lookahead_bank;
  window_count_t                                    window_count_q;
  window_count_t                                    window_count_d;
  window_count_t                                    window_room;
  window_count_t                                    pops;
  iq_entry_t     [LookaheadDepth-1:0]               lookahead;
  tuple_t        [LookaheadDepth-1:0]               lookahead_tuple;
  iq_entry_t     [      NumSlots-1:0]               head;

  // Stage signals
  tuple_lookup_t [LookaheadDepth-1:0]               lookup;
  match_t        [      NumSlots-1:0]               match;
  logic          [      NumSlots-1:0]               match_valid;
  record_t       [   RecordDepth-1:0][NumSlots-1:0] record;
  record_flags_t [   RecordDepth-1:0][NumSlots-1:0] record_flags;
  slot_rows_t    [      NumSlots-1:0]               slot_rows;
  logic          [      NumSlots-1:0]               writer;
  logic                                             marker;
  slot_count_t                                      take;
  slot_count_t                                      issued;
  logic                                             active_copy;
  logic                                             flush_busy;
  logic                                             records_busy;

  // Credits
  credit_t                                          credit_q;
  credit_t                                          credit_d;

  // Compact the lanes of a beat in lane order
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    assign lane_entry[l] = '{marker: 1'b0, tuple: beat_i.tuple[l], weight: beat_i.weight[l]};
  end

  always_comb begin
    push         = 2'b00;
    push_data[0] = lane_entry[0];
    push_data[1] = lane_entry[NumLanes-1];
    if (beat_i.marker) begin
      push[0]      = 1'b1;
      push_data[0] = '{marker: 1'b1, default: '0};
    end else if (beat_i.valid[0]) begin
      push[0] = 1'b1;
      push[1] = NumLanes > 1 && beat_i.valid[NumLanes-1];
    end else if (beat_i.valid[NumLanes-1]) begin
      push[0]      = 1'b1;
      push_data[0] = lane_entry[NumLanes-1];
    end
  end

  tcms_fifo #(
      .T    (iq_entry_t),
      .Depth(IssueQueueDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .push_i      (push),
      .push_data_i (push_data),
      .pop_i       (pop),
      .head_data_o (head_data),
      .head_valid_o(head_valid),
      .count_o     (queue_count),
      .free_o      (queue_free)
  );

  assign iq_free_o   = queue_free;

  // Refill the window from the queue, counting only the room at cycle start
  assign window_room = window_count_t'(WindowDepth) - window_count_q;
  assign pop[0]      = head_valid[0] && window_room >= window_count_t'(1);
  assign pop[1]      = head_valid[1] && window_room >= window_count_t'(2);
  assign pops        = window_count_t'(pop[0]) + window_count_t'(pop[1]);

  // Decode the banks of the queue heads before the shift
  for (genvar k = 0; k < 2; k++) begin : g_head_bank
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      assign head_bank[k][r] = bank_hot_t'(1) << head_data[k].tuple[r][BankWidth-1:0];
    end
  end

  for (genvar i = 0; i < SourceDepth; i++) begin : g_source
    if (i < WindowDepth) begin : g_window
      always_comb begin
        if (window_count_t'(i) < window_count_q) begin
          source[i]      = window_q[i];
          source_bank[i] = window_bank_q[i];
        end else if (window_count_t'(i) == window_count_q) begin
          source[i]      = head_data[0];
          source_bank[i] = head_bank[0];
        end else begin
          source[i]      = head_data[1];
          source_bank[i] = head_bank[1];
        end
      end
    end else begin : g_queue
      always_comb begin
        if (window_count_t'(i) == window_count_q) begin
          source[i]      = head_data[0];
          source_bank[i] = head_bank[0];
        end else begin
          source[i]      = head_data[1];
          source_bank[i] = head_bank[1];
        end
      end
    end
  end

  // Shift out the taken entries
  always_comb begin
    window_count_d = window_count_q - window_count_t'(take) + pops;
    for (int p = 0; p < WindowDepth; p++) begin
      window_d[p]      = source[p];
      window_bank_d[p] = source_bank[p];
      for (int t = 1; t <= NumSlots; t++) begin
        if (take == slot_count_t'(t)) begin
          window_d[p]      = source[p+t];
          window_bank_d[p] = source_bank[p+t];
        end
      end
      window_en[p] = window_count_t'(p) < window_count_d
                     && (take != '0 || window_count_t'(p) >= window_count_q);
    end
  end

  for (genvar p = 0; p < WindowDepth; p++) begin : g_window
    logic entry_clk;

    tcms_clock_gate u_entry_gate (
        .clk_i    (clk_i),
        .en_i     (window_en[p]),
        .test_en_i(test_en_i),
        .clk_o    (entry_clk)
    );

    tcms_pipe_reg #(
        .T(iq_entry_t)
    ) u_entry (
        .clk_i(entry_clk),
        .en_i (window_en[p]),
        .d_i  (window_d[p]),
        .q_o  (window_q[p])
    );

    tcms_pipe_reg #(
        .T(tuple_banks_t)
    ) u_bank (
        .clk_i(entry_clk),
        .en_i (window_en[p]),
        .d_i  (window_bank_d[p]),
        .q_o  (window_bank_q[p])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_d;
    end
  end

  for (genvar j = 0; j < LookaheadDepth; j++) begin : g_lookahead
    assign lookahead[j]       = window_q[j];
    assign lookahead_tuple[j] = window_q[j].tuple;
    assign lookahead_bank[j]  = window_bank_q[j];
  end

  for (genvar c = 0; c < NumSlots; c++) begin : g_head
    assign head[c] = window_q[c];
  end

  // Tags, replacement order and flush
  tcms_sb_tags u_tags (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .lookup_tuple_i(lookahead_tuple),
      .lookup_bank_i (lookahead_bank),
      .lookup_o      (lookup),
      .slot_rows_i   (slot_rows),
      .writer_i      (writer),
      .marker_i      (marker),
      .commit_i      (commit_i),
      .active_copy_o (active_copy),
      .flush_busy_o  (flush_busy),
      .flush_o       (flush_o),
      .flush_done_o  (flush_done_o)
  );

  // Match stage
  tcms_sb_match u_match (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .test_en_i     (test_en_i),
      .window_i      (lookahead),
      .window_count_i(window_count_q),
      .lookup_i      (lookup),
      .record_i      (record),
      .record_flags_i(record_flags),
      .active_copy_i (active_copy),
      .slot_rows_i   (slot_rows),
      .writer_i      (writer),
      .marker_i      (marker),
      .take_i        (take),
      .match_o       (match),
      .match_valid_o (match_valid)
  );

  // Issue stage
  tcms_sb_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (test_en_i),
      .head_i          (head),
      .match_i         (match),
      .match_valid_i   (match_valid),
      .credit_i        (credit_q),
      .clearing_i      (clearing_i),
      .flush_busy_i    (flush_busy),
      .active_copy_i   (active_copy),
      .slot_rows_o     (slot_rows),
      .writer_o        (writer),
      .marker_o        (marker),
      .take_o          (take),
      .issued_o        (issued),
      .issue_o         (issue_o),
      .a_group_weight_o(a_group_weight_o),
      .record_o        (record),
      .record_flags_o  (record_flags),
      .folds_o         (folds_o),
      .busy_o          (records_busy)
  );

  // Take a credit per issued update, folds included
  assign credit_d = credit_q - credit_t'(issued) + credit_t'(credit_return_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= credit_t'(ReportFifoDepth);
    end else begin
      credit_q <= credit_d;
    end
  end

  assign active_copy_o = active_copy;
  always_comb begin
    idle_o = queue_count == '0 && window_count_q == '0 && !records_busy && !flush_busy;
    for (int s = 0; s < NumSlots; s++) begin
      idle_o &= !commit_i[s].valid && !commit_i[s].marker;
    end
  end

  // Queue and window
  `TCMS_ASSERT(MarkerBeatEmpty_A, beat_i.marker |-> beat_i.valid == '0)
  `TCMS_ASSERT(PushWithinFree_A, queue_count_t'(push[0]) + queue_count_t'(push[1]) <= queue_free)
  if (WindowDepth < (1 << WindowCountWidth) - 1) begin : g_window_bound
    `TCMS_ASSERT(WindowBound_A, window_count_q <= window_count_t'(WindowDepth))
  end
  `TCMS_ASSERT(TakeWithinWindow_A, window_count_t'(take) <= window_count_q)
  `TCMS_ASSERT(NoIssueWhileClearing_A, clearing_i |-> take == '0)

  for (genvar j = 0; j < LookaheadDepth; j++) begin : g_check_bank
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      `TCMS_ASSERT(BankHotMatches_A,
                   window_count_t'(j) < window_count_q
                   |-> window_bank_q[j][r] == bank_hot_t'(1) << window_q[j].tuple[r][BankWidth-1:0])
    end
  end

  `TCMS_ASSERT_INIT(WriteRecordKept_A, RecordDepth >= WriteDistance)

  // Credits
  `TCMS_ASSERT(CreditBound_A, credit_q <= credit_t'(ReportFifoDepth))
  `TCMS_ASSERT(CreditNotNegative_A, 32'(credit_q) + 32'(credit_return_i) >= 32'(issued))
  `TCMS_ASSERT(CreditReturnBound_A,
               32'(credit_q) + 32'(credit_return_i) - 32'(issued) <= ReportFifoDepth)

  // Issued slots keep their order, their banks and their distances
  for (genvar s = 0; s < NumSlots; s++) begin : g_check_slot
    `TCMS_ASSERT(MarkerNotUpdate_A, issue_o[s].marker |-> !issue_o[s].valid)
    `TCMS_ASSERT(IssueKnown_A, issue_o[s].valid |-> !$isunknown(issue_o[s]))
    `TCMS_ASSERT(FoldDistRange_A,
                 issue_o[s].valid && issue_o[s].fold |-> issue_o[s].fold_dist <= 2'd2)
    if (s > 0) begin : g_upper
      `TCMS_ASSERT(MarkerSlotZero_A, !issue_o[s].marker)
      `TCMS_ASSERT(SlotOrder_A, issue_o[s].valid |-> issue_o[s-1].valid)
      `TCMS_ASSERT(MarkerAlone_A, issue_o[0].marker |-> !issue_o[s].valid)
      for (genvar r = 0; r < NumRows; r++) begin : g_row
        `TCMS_ASSERT(OneSlotPerBank_A,
                     issue_o[s].valid && !issue_o[s].fold && issue_o[s-1].valid
                     && !issue_o[s-1].fold
                     |-> issue_o[s].tuple[r][BankWidth-1:0] != issue_o[s-1].tuple[r][BankWidth-1:0])
      end
    end

    for (genvar r = 0; r < NumRows; r++) begin : g_row
      bank_t bank;
      way_t  way;
      logic  way_in_flight;
      logic  shared_near;
      logic  macro_read;
      logic  pair_written;

      assign bank = slot_rows[s].tuple[r][BankWidth-1:0];
      assign way  = slot_rows[s].way[r];

      // Recompute the busy ways and near sharers from the records directly
      always_comb begin
        way_in_flight = 1'b0;
        shared_near   = 1'b0;
        for (int d = 0; d < RecordDepth; d++) begin
          for (int o = 0; o < NumSlots; o++) begin
            way_in_flight |= record_flags[d][o].writer && record[d][o].target[r]
                             && record[d][o].tuple[r][BankWidth-1:0] == bank && record[d][o].way[r] == way;
          end
        end
        for (int o = 0; o < NumSlots; o++) begin
          way_in_flight |= commit_i[o].valid && !commit_i[o].fold
                           && (commit_i[o].hit[r] || commit_i[o].alloc[r])
                           && commit_i[o].tuple[r][BankWidth-1:0] == bank && commit_i[o].way[r] == way;
          shared_near |= record_flags[0][o].writer && record[0][o].copy == active_copy
                         && (record[0][o].tuple[r] == slot_rows[s].tuple[r]
                             || (record[0][o].victim_wb[r] && record[0][o].tuple[r][BankWidth-1:0] == bank
                                 && record[0][o].victim_word[r] == slot_rows[s].tuple[r][IndexWidth-1:BankWidth]));
          if (o < s) begin
            shared_near |= writer[o] && slot_rows[o].tuple[r] == slot_rows[s].tuple[r];
          end
        end
      end

      // Recompute the commit writes that land on the edge of the R1 read
      always_comb begin
        macro_read   = writer[s] && !slot_rows[s].hit[r] && match[s].row[r].fwd.stage == FwdNone;
        pair_written = 1'b0;
        for (int o = 0; o < NumSlots; o++) begin
          logic  victim;
          word_t written;
          victim = record[WriteDistance-1][o].victim_wb[r];
          written = victim ? record[WriteDistance-1][o].victim_word[r]
                           : record[WriteDistance-1][o].tuple[r][IndexWidth-1:BankWidth];
          pair_written |= record_flags[WriteDistance-1][o].writer
                          && record[WriteDistance-1][o].copy == active_copy
                          && (victim || !record[WriteDistance-1][o].target[r])
                          && record[WriteDistance-1][o].tuple[r][BankWidth-1:0] == bank
                          && {1'b0, written} >> 1
                             == {1'b0, slot_rows[s].tuple[r][IndexWidth-1:BankWidth]} >> 1;
        end
      end

      `TCMS_ASSERT(NoVictimFromBusyWay_A, writer[s] && slot_rows[s].alloc[r] |-> !way_in_flight)
      `TCMS_ASSERT(NoDependenceBelowTwo_A, writer[s] |-> !shared_near)
      `TCMS_ASSERT(NoReadOnPairWrite_A, macro_read |-> !pair_written)
    end
  end

  `TCMS_ASSERT(FoldsKnown_A, !$isunknown(folds_o))
  `TCMS_ASSERT(FlushKnown_A, !$isunknown(flush_o))

endmodule

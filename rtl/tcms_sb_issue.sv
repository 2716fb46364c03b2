// Issue stage of the scoreboard

`include "tcms_assert.svh"

module tcms_sb_issue
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          test_en_i,
    // Candidates and their match results
    input  iq_entry_t     [   NumSlots-1:0]               head_i,
    input  match_t        [   NumSlots-1:0]               match_i,
    input  logic          [   NumSlots-1:0]               match_valid_i,
    // Issue conditions
    input  credit_t                                       credit_i,
    input  logic                                          clearing_i,
    input  logic                                          flush_busy_i,
    input  logic                                          active_copy_i,
    // Decisions of this cycle
    output slot_rows_t    [   NumSlots-1:0]               slot_rows_o,
    output logic          [   NumSlots-1:0]               writer_o,
    output logic                                          marker_o,
    output slot_count_t                                   take_o,
    output slot_count_t                                   issued_o,
    // Registered issue records and in-flight state
    output issue_t        [   NumSlots-1:0]               issue_o,
    output group_weight_t [   NumSlots-1:0]               a_group_weight_o,
    output record_t       [RecordDepth-1:0][NumSlots-1:0] record_o,
    output record_flags_t [RecordDepth-1:0][NumSlots-1:0] record_flags_o,
    output logic          [    SlotWidth:0]               folds_o,
    output logic                                          busy_o
);

  // Fold targets: the records issued one cycle ago, then two cycles ago
  localparam int unsigned Targets = 2 * NumSlots;

  typedef logic [Targets-1:0] target_mask_t;
  typedef group_weight_t [Targets-1:0] target_sums_t;

  slot_rows_t    [   NumSlots-1:0]                rows;
  logic          [   NumSlots-1:0]                fold;
  logic          [   NumSlots-1:0]                from_pair;
  logic          [   NumSlots-1:0]                wait_dependence;
  logic          [   NumSlots-1:0]                wait_write;
  target_mask_t  [   NumSlots-1:0]                target;
  logic          [   NumSlots-1:0][          1:0] fold_dist;
  logic          [   NumSlots-1:0][SlotWidth-1:0] fold_slot;
  logic          [   NumSlots-1:0]                go;
  logic                                           marker_go;
  group_weight_t [   NumSlots-1:0]                weight;
  group_weight_t [   NumSlots-1:0]                prefix;

  issue_t        [   NumSlots-1:0]                issue_d;
  logic          [   NumSlots-1:0]                issue_en;
  logic          [   NumSlots-1:0]                issue_clk;
  issue_t        [   NumSlots-1:0]                issue_data_q;
  logic          [   NumSlots-1:0]                issue_valid_q;
  logic                                           issue_marker_q;

  group_weight_t [   FarDepth-1:0][ NumSlots-1:0] sum_d;
  group_weight_t [   FarDepth-1:0][ NumSlots-1:0] sum_q;
  logic          [   FarDepth-1:0][ NumSlots-1:0] sum_en;
  target_sums_t                                   open_sum;

  record_flags_t [RecordDepth-1:0][ NumSlots-1:0] flags_q;
  record_t       [   NumSlots-1:0]                record_first;
  record_flags_t [   NumSlots-1:0]                flags_first;
  record_t       [RecordDepth-2:0][ NumSlots-1:0] record_later;
  record_flags_t [RecordDepth-2:0][ NumSlots-1:0] flags_later_q;

  // Resolve the cache path of every row
  for (genvar c = 0; c < NumSlots; c++) begin : g_rows
    always_comb begin
      rows[c]       = '0;
      rows[c].tuple = head_i[c].tuple;
      for (int r = 0; r < NumRows; r++) begin
        logic  hit;
        line_t lru;
        logic  busy;
        hit = match_i[c].row[r].hit;
        lru = match_i[c].row[r].use_next ? match_i[c].row[r].next : match_i[c].row[r].lru;
        busy = match_i[c].row[r].use_next ? match_i[c].row[r].next_busy
                                          : match_i[c].row[r].lru_busy;
        rows[c].hit[r] = hit;
        rows[c].alloc[r] = !hit && !busy && !lru.blocked;
        rows[c].way[r] = hit ? match_i[c].row[r].hit_way : lru.way;
        rows[c].victim_wb[r] = !hit && !busy && !lru.blocked && lru.valid && lru.dirty;
        rows[c].victim_word[r] = lru.word;
      end
    end
    assign weight[c] = group_weight_t'(head_i[c].weight);
  end

  // Find the youngest older toucher: the slot ahead, then the records of
  // one cycle ago from slot 1 down, then the far match
  always_comb begin
    for (int c = 0; c < NumSlots; c++) begin
      logic found;
      found        = 1'b0;
      fold[c]      = 1'b0;
      from_pair[c] = 1'b0;
      target[c]    = '0;
      if (c > 0 && match_i[c].pair_share) begin
        found        = 1'b1;
        fold[c]      = match_i[c].pair_full;
        from_pair[c] = 1'b1;
      end
      for (int k = 0; k < NumSlots; k++) begin
        int s;
        s = NumSlots - 1 - k;
        if (!found && match_i[c].near_share[s]) begin
          found     = 1'b1;
          fold[c]   = match_i[c].near_full[s];
          target[c] = target_mask_t'(1) << s;
        end
      end
      if (!found && match_i[c].far_fold) begin
        found     = 1'b1;
        fold[c]   = 1'b1;
        target[c] = target_mask_t'(1) << (NumSlots + int'(match_i[c].far_slot));
      end
      wait_dependence[c] = found && !fold[c];
      // Wait a cycle, then read after the write of the pair word
      wait_write[c]      = match_i[c].write_clash && !fold[c];
    end

    // A fold into the slot ahead joins that slot's own group
    for (int c = 1; c < NumSlots; c++) begin
      if (from_pair[c] && fold[c-1]) begin
        target[c] = target[c-1];
      end
    end
  end

  // Decide issue in order
  always_comb begin
    marker_go = match_valid_i[0] && head_i[0].marker && !flush_busy_i && !clearing_i;
    go[0] = match_valid_i[0] && !head_i[0].marker && !wait_dependence[0] && !wait_write[0]
            && credit_i != '0 && !clearing_i;
    for (int c = 1; c < NumSlots; c++) begin
      logic conflict;
      logic ahead;
      ahead = c == 1 ? go[0] : 1'b0;
      conflict = match_i[c].pair_bank && !fold[c] && !fold[c-1];
      go[c]    = ahead && match_valid_i[c] && !head_i[c].marker && !wait_dependence[c]
                 && !wait_write[c] && !conflict && credit_i > credit_t'(c);
    end
  end

  always_comb begin
    issued_o = '0;
    for (int c = 0; c < NumSlots; c++) begin
      issued_o += slot_count_t'(go[c]);
    end
    take_o = marker_go ? slot_count_t'(1) : issued_o;
  end

  assign writer_o    = go & ~fold;
  assign marker_o    = marker_go;
  assign slot_rows_o = rows;

  // Fold distance and slot as the update engine sees them
  always_comb begin
    for (int c = 0; c < NumSlots; c++) begin
      fold_dist[c] = 2'd0;
      fold_slot[c] = '0;
      for (int s = 0; s < NumSlots; s++) begin
        if (target[c][s]) begin
          fold_dist[c] = 2'd1;
          fold_slot[c] = SlotWidth'(s);
        end
        if (target[c][NumSlots+s]) begin
          fold_dist[c] = 2'd2;
          fold_slot[c] = SlotWidth'(s);
        end
      end
    end
  end

  // Group sums still open to folds
  for (genvar s = 0; s < NumSlots; s++) begin : g_open
    assign open_sum[s]          = sum_q[0][s];
    assign open_sum[NumSlots+s] = sum_q[1][s];
  end

  // Form every candidate prefix in parallel and select once the fold is known
  always_comb begin
    group_weight_t summed;
    summed    = '0;
    prefix[0] = weight[0];
    for (int x = 0; x < Targets; x++) begin
      if (target[0][x]) begin
        summed = summed | (open_sum[x] + weight[0]);
      end
    end
    if (fold[0]) begin
      prefix[0] = summed;
    end
  end

  if (NumSlots > 1) begin : g_second
    always_comb begin
      group_weight_t direct;
      group_weight_t through;
      direct  = '0;
      through = weight[0] + weight[1];
      for (int x = 0; x < Targets; x++) begin
        if (target[1][x]) begin
          direct = direct | (open_sum[x] + weight[1]);
        end
        if (target[0][x] && fold[0]) begin
          through = open_sum[x] + weight[0] + weight[1];
        end
      end
      prefix[1] = weight[1];
      if (fold[1]) begin
        prefix[1] = from_pair[1] ? through : direct;
      end
    end
  end

  // Build the issue records
  for (genvar c = 0; c < NumSlots; c++) begin : g_issue
    always_comb begin
      issue_d[c]        = '0;
      issue_d[c].valid  = go[c];
      issue_d[c].marker = c == 0 && marker_go;
      issue_d[c].copy   = active_copy_i;
      issue_d[c].fold   = fold[c];
      issue_d[c].tuple  = head_i[c].tuple;
      issue_d[c].weight = head_i[c].weight;
      issue_d[c].prefix = prefix[c];
      if (fold[c]) begin
        issue_d[c].fold_dist = fold_dist[c];
        issue_d[c].fold_slot = fold_slot[c];
      end else begin
        issue_d[c].hit         = rows[c].hit;
        issue_d[c].alloc       = rows[c].alloc;
        issue_d[c].victim_wb   = rows[c].victim_wb;
        issue_d[c].way         = rows[c].way;
        issue_d[c].victim_word = rows[c].victim_word;
        for (int r = 0; r < NumRows; r++) begin
          issue_d[c].fwd[r] = match_i[c].row[r].fwd;
        end
      end
    end

    assign issue_en[c] = go[c] || (c == 0 && marker_go);

    tcms_clock_gate u_issue_gate (
        .clk_i    (clk_i),
        .en_i     (issue_en[c]),
        .test_en_i(test_en_i),
        .clk_o    (issue_clk[c])
    );

    tcms_pipe_reg #(
        .T(issue_t)
    ) u_issue (
        .clk_i(issue_clk[c]),
        .en_i (issue_en[c]),
        .d_i  (issue_d[c]),
        .q_o  (issue_data_q[c])
    );

    always_comb begin
      issue_o[c]        = issue_data_q[c];
      issue_o[c].valid  = issue_valid_q[c];
      issue_o[c].marker = c == 0 && issue_marker_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q  <= '0;
      issue_marker_q <= 1'b0;
    end else begin
      issue_valid_q  <= go;
      issue_marker_q <= marker_go;
    end
  end

  // Keep group sums until the target reaches A
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      sum_d[0][s]  = weight[s];
      sum_en[0][s] = go[s];
      if (s == 0 && NumSlots > 1) begin
        if (go[NumSlots-1] && fold[NumSlots-1] && from_pair[NumSlots-1] && !fold[0]) begin
          sum_d[0][s] = prefix[NumSlots-1];
        end
      end
      for (int d = 1; d < FarDepth; d++) begin
        sum_d[d][s]  = sum_q[d-1][s];
        sum_en[d][s] = flags_q[d-1][s].update;
        for (int c = 0; c < NumSlots; c++) begin
          if (go[c] && fold[c] && target[c][(d-1)*NumSlots+s]) begin
            sum_d[d][s] = prefix[c];
          end
        end
      end
    end
  end

  for (genvar d = 0; d < FarDepth; d++) begin : g_sum_stage
    for (genvar s = 0; s < NumSlots; s++) begin : g_sum_slot
      logic sum_clk;

      tcms_clock_gate u_sum_gate (
          .clk_i    (clk_i),
          .en_i     (sum_en[d][s]),
          .test_en_i(test_en_i),
          .clk_o    (sum_clk)
      );

      tcms_pipe_reg #(
          .T(group_weight_t)
      ) u_sum (
          .clk_i(sum_clk),
          .en_i (sum_en[d][s]),
          .d_i  (sum_d[d][s]),
          .q_o  (sum_q[d][s])
      );
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_weight
    assign a_group_weight_o[s] = sum_q[FarDepth-1][s];
  end

  // In-flight records, the first one read from the issue register
  for (genvar s = 0; s < NumSlots; s++) begin : g_record
    always_comb begin
      record_first[s].copy        = issue_data_q[s].copy;
      record_first[s].tuple       = issue_data_q[s].tuple;
      record_first[s].target      = issue_data_q[s].hit | issue_data_q[s].alloc;
      record_first[s].way         = issue_data_q[s].way;
      record_first[s].victim_wb   = issue_data_q[s].victim_wb;
      record_first[s].victim_word = issue_data_q[s].victim_word;
      flags_first[s].update       = issue_valid_q[s];
      flags_first[s].writer       = issue_valid_q[s] && !issue_data_q[s].fold;
      flags_first[s].marker       = s == 0 && issue_marker_q;
    end

    for (genvar d = 1; d < RecordDepth; d++) begin : g_stage
      logic record_clk;

      tcms_clock_gate u_record_gate (
          .clk_i    (clk_i),
          .en_i     (flags_q[d-1][s].writer),
          .test_en_i(test_en_i),
          .clk_o    (record_clk)
      );

      tcms_pipe_reg #(
          .T(record_t)
      ) u_record (
          .clk_i(record_clk),
          .en_i (flags_q[d-1][s].writer),
          .d_i  (record_o[d-1][s]),
          .q_o  (record_later[d-1][s])
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          flags_later_q[d-1][s] <= '0;
        end else begin
          flags_later_q[d-1][s] <= flags_q[d-1][s];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      record_o[0][s] = record_first[s];
      flags_q[0][s]  = flags_first[s];
      for (int d = 1; d < RecordDepth; d++) begin
        record_o[d][s] = record_later[d-1][s];
        flags_q[d][s]  = flags_later_q[d-1][s];
      end
    end
  end

  assign record_flags_o = flags_q;

  always_comb begin
    folds_o = '0;
    busy_o  = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      folds_o += (SlotWidth + 1)'(issue_valid_q[s] && issue_data_q[s].fold);
      for (int d = 0; d < RecordDepth; d++) begin
        busy_o |= flags_q[d][s].update || flags_q[d][s].marker;
      end
    end
  end

  // Issue order and fold targets
  `TCMS_ASSERT_INIT(SlotCount_A, NumSlots == 1 || NumSlots == 2)
  `TCMS_ASSERT(MarkerAlone_A, marker_go |-> go == '0)
  `TCMS_ASSERT(FoldOneTarget_A, go[0] && fold[0] |-> $onehot(target[0]))
  for (genvar c = 1; c < NumSlots; c++) begin : g_order
    `TCMS_ASSERT(SlotInOrder_A, go[c] |-> go[c-1])
    `TCMS_ASSERT(FoldTargetKnown_A,
                 go[c] && fold[c] |-> $onehot(target[c]) || (from_pair[c] && !fold[c-1]))
  end

endmodule

// Bank controller

`include "tcms_assert.svh"

module tcms_bank_ctrl
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    // Tile word address of the RAM wrapper's clear port
    localparam int unsigned TileWords     = 128,
    localparam int unsigned TileAddrWidth = $clog2(TileWords)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               test_en_i,
    // Update pipeline
    input  issue_t    [       NumSlots-1:0]                    issue_i,
    output issue_t    [       NumSlots-1:0]                    a_issue_o,
    output read_t     [       NumSlots-1:0]                    a_read_o,
    input  commit_t   [       NumSlots-1:0]                    commit_i,
    // Flush of the old copy
    input  flush_wb_t [        NumRows-1:0][  BanksPerRow-1:0] flush_i,
    input  logic                                               active_copy_i,
    // Drain port on the shadow copy
    input  drain_rd_t                                          drain_rd_i,
    output counter_t  [CountersPerBeat-1:0][              1:0] drain_rdata_o,
    input  drain_wr_t                                          drain_wr_i,
    // Touched regions of the shadow copy
    output logic      [        NumRows-1:0][RegionsPerRow-1:0] touched_o,
    input  logic                                               touch_clr_i,
    input  row_t                                               touch_clr_row_i,
    input  region_t                                            touch_clr_region_i,
    // Reset clear
    output logic                                               clearing_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned GroupShift = (BankGroups > 1) ? $clog2(BankGroups) : 0;
  localparam int unsigned BurstShift = $clog2(BurstBeats);

  typedef logic [NumRows-1:0][RegionsPerRow-1:0] touched_t;

  typedef struct packed {
    row_t   row;
    group_t group;
  } drain_sel_t;

  logic                                                 shadow_copy;

  logic       [     NumSlots-1:0]                       r2_en;
  logic       [     NumSlots-1:0]                       r2_clk;
  issue_t     [     NumSlots-1:0]                       r2_issue;
  logic       [     NumSlots-1:0]                       r2_valid_q;
  logic       [     NumSlots-1:0]                       r2_marker_q;
  read_t      [     NumSlots-1:0]                       r2_read;
  issue_t     [     NumSlots-1:0]                       a_issue;
  logic       [     NumSlots-1:0]                       a_valid_q;
  logic       [     NumSlots-1:0]                       a_marker_q;
  logic       [     NumSlots-1:0]                       a_en;
  logic       [     NumSlots-1:0]                       a_clk;

  counter_t   [      NumRows-1:0][BanksPerRow-1:0]      bank_value;
  counter_t   [      NumRows-1:0][BanksPerRow-1:0]      bank_way_data;
  counter_t   [      NumRows-1:0][BanksPerRow-1:0][1:0] bank_drain_rdata;

  logic                                                 clearing_q;
  logic                                                 sweep_q;
  logic                                                 sweep_last;
  logic       [   ClearWidth-1:0]                       clear_addr_q;
  logic       [TileAddrWidth-1:0]                       clear_addr;

  drain_sel_t                                           drain_sel;
  drain_sel_t                                           drain_sel_q;

  touched_t   [       Copies-1:0]                       touched_q;
  touched_t   [       Copies-1:0]                       touched_d;

  function automatic word_t word_of(index_t index);
    return word_t'(index >> BankWidth);
  endfunction

  function automatic region_t region_of(word_t word, bank_t bank);
    logic [31:0] beat;
    beat = (32'(word) << GroupShift) | (32'(bank) >> 2);
    return region_t'(beat >> BurstShift);
  endfunction

  assign shadow_copy = !active_copy_i;

  // Sweep every tile word after reset, from the first edge after its release.
  // The tile clear is a write enable, so a sweep held at word 0 in reset
  // would write every tile on every edge while the clock runs.
  assign sweep_last  = clear_addr_q == ClearWidth'(ClearWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      sweep_q      <= 1'b0;
      clear_addr_q <= '0;
    end else if (sweep_q) begin
      clearing_q   <= !sweep_last;
      sweep_q      <= !sweep_last;
      clear_addr_q <= clear_addr_q + 1'b1;
    end else if (clearing_q) begin
      sweep_q <= 1'b1;
    end
  end

  assign clearing_o = clearing_q;
  assign clear_addr = TileAddrWidth'(clear_addr_q);

  // Register the issue record into R2
  for (genvar s = 0; s < NumSlots; s++) begin : g_r2
    assign r2_en[s] = issue_i[s].valid || issue_i[s].marker;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        r2_valid_q[s]  <= 1'b0;
        r2_marker_q[s] <= 1'b0;
      end else begin
        r2_valid_q[s]  <= issue_i[s].valid;
        r2_marker_q[s] <= issue_i[s].marker;
      end
    end

    tcms_clock_gate u_r2_gate (
        .clk_i    (clk_i),
        .en_i     (r2_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (r2_clk[s])
    );

    tcms_pipe_reg #(
        .T(issue_t)
    ) u_issue (
        .clk_i(r2_clk[s]),
        .en_i (r2_en[s]),
        .d_i  (issue_i[s]),
        .q_o  (r2_issue[s])
    );
  end

  // Banks
  for (genvar r = 0; r < NumRows; r++) begin : g_row
    for (genvar b = 0; b < BanksPerRow; b++) begin : g_bank
      localparam int unsigned Group = b / CountersPerBeat;
      localparam int unsigned Lane = b % CountersPerBeat;

      logic     [NumSlots-1:0] issue_access;
      logic     [NumSlots-1:0] issue_read;
      logic                    access;
      logic                    read;
      logic                    copy;
      word_t                   word;
      logic                    hit;
      way_t                    way;

      logic     [NumSlots-1:0] commit_access;
      logic     [NumSlots-1:0] commit_cached;
      logic     [NumSlots-1:0] commit_bypass;
      logic     [NumSlots-1:0] commit_victim;
      logic                    way_write;
      way_t                    way_write_way;
      counter_t                way_write_data;
      logic                    macro_write;
      logic                    macro_write_copy;
      word_t                   macro_write_word;
      counter_t                macro_write_data;

      logic                    drain_read;
      logic                    drain_write;

      // Pick the slot that reads this bank at R1, at most one slot reaches a bank
      always_comb begin
        copy = 1'b0;
        word = '0;
        hit  = 1'b0;
        way  = '0;
        for (int s = 0; s < NumSlots; s++) begin
          issue_access[s] = issue_i[s].valid && !issue_i[s].fold
                            && issue_i[s].tuple[r][BankWidth-1:0] == bank_t'(b);
          // A forwarded row takes its counter from the update engine, so its read is skipped.
          issue_read[s] = issue_access[s] && !issue_i[s].hit[r]
                          && issue_i[s].fwd[r].stage == FwdNone;
          copy |= issue_access[s] && issue_i[s].copy;
          word |= issue_access[s] ? word_of(issue_i[s].tuple[r]) : '0;
          hit |= issue_access[s] && issue_i[s].hit[r];
          way |= issue_access[s] ? issue_i[s].way[r] : '0;
        end
      end

      assign access = |issue_access;
      assign read   = |issue_read;

      // Collect the commit writes at C
      always_comb begin
        way_write        = 1'b0;
        way_write_way    = '0;
        way_write_data   = '0;
        macro_write      = 1'b0;
        macro_write_copy = 1'b0;
        macro_write_word = '0;
        macro_write_data = '0;
        for (int s = 0; s < NumSlots; s++) begin
          commit_access[s] = commit_i[s].valid && !commit_i[s].fold
                             && commit_i[s].tuple[r][BankWidth-1:0] == bank_t'(b);
          commit_cached[s] = commit_access[s] && (commit_i[s].hit[r] || commit_i[s].alloc[r]);
          commit_bypass[s] = commit_access[s] && !(commit_i[s].hit[r] || commit_i[s].alloc[r])
                             && commit_i[s].changed[r];
          // The victim takes the macro port, while the allocating update writes its way.
          commit_victim[s] = commit_access[s] && commit_i[s].victim_wb[r];

          way_write |= commit_cached[s];
          way_write_way |= commit_cached[s] ? commit_i[s].way[r] : '0;
          way_write_data |= commit_cached[s] ? commit_i[s].value[r] : '0;

          macro_write |= commit_bypass[s] || commit_victim[s];
          macro_write_copy |= commit_access[s] && commit_i[s].copy;
          macro_write_word |= commit_bypass[s] ? word_of(commit_i[s].tuple[r]) : '0;
          macro_write_word |= commit_victim[s] ? commit_i[s].victim_word[r] : '0;
          macro_write_data |= commit_bypass[s] ? commit_i[s].value[r] : '0;
          macro_write_data |= commit_victim[s] ? commit_i[s].victim[r] : '0;
        end
      end

      // Decode the drain access
      assign drain_read  = drain_rd_i.valid && drain_rd_i.row == row_t'(r)
                           && drain_rd_i.group == group_t'(Group);
      assign drain_write = drain_wr_i.valid && drain_wr_i.row == row_t'(r)
                           && drain_wr_i.group == group_t'(Group)
                           && (|drain_wr_i.mask[Lane]);

      tcms_bank u_bank (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .test_en_i         (test_en_i),
          .access_i          (access),
          .read_i            (read),
          .copy_i            (copy),
          .word_i            (word),
          .hit_i             (hit),
          .way_i             (way),
          .value_o           (bank_value[r][b]),
          .way_data_o        (bank_way_data[r][b]),
          .way_write_i       (way_write),
          .way_write_way_i   (way_write_way),
          .way_write_data_i  (way_write_data),
          .macro_write_i     (macro_write),
          .macro_write_copy_i(macro_write_copy),
          .macro_write_word_i(macro_write_word),
          .macro_write_data_i(macro_write_data),
          .shadow_copy_i     (shadow_copy),
          .flush_i           (flush_i[r][b]),
          .drain_read_i      (drain_read),
          .drain_read_pair_i (drain_rd_i.pair),
          .drain_rdata_o     (bank_drain_rdata[r][b]),
          .drain_write_i     (drain_write),
          .drain_write_pair_i(drain_wr_i.pair),
          .drain_write_mask_i(drain_wr_i.mask[Lane]),
          .clear_i           (sweep_q),
          .clear_addr_i      (clear_addr)
      );

      // One slot per bank and stage
      `TCMS_ASSERT(OneIssuePerBank_A, $onehot0(issue_access))
      `TCMS_ASSERT(OneCommitPerBank_A, $onehot0(commit_access))

      // Old-copy traffic is over before the flush and the drain touch that copy
      `TCMS_ASSERT(FlushAfterOldCommits_A,
                   flush_i[r][b].valid |-> !(access && copy == shadow_copy)
                                           && !((way_write || macro_write)
                                                && macro_write_copy == shadow_copy))
      `TCMS_ASSERT(DrainAfterOldCommits_A,
                   drain_read || drain_write |-> !(access && copy == shadow_copy)
                                                 && !((way_write || macro_write)
                                                      && macro_write_copy == shadow_copy))
    end
  end

  // Select each row's counter and victim at R2
  for (genvar s = 0; s < NumSlots; s++) begin : g_select
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      bank_t bank;

      assign bank = r2_issue[s].tuple[r][BankWidth-1:0];
      assign r2_read[s].value[r] = bank_value[r][bank];
      assign r2_read[s].victim[r] = r2_issue[s].victim_wb[r] ? bank_way_data[r][bank] : '0;
    end

    // Register into stage A
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        a_valid_q[s]  <= 1'b0;
        a_marker_q[s] <= 1'b0;
      end else begin
        a_valid_q[s]  <= r2_valid_q[s];
        a_marker_q[s] <= r2_marker_q[s];
      end
    end

    assign a_en[s] = r2_valid_q[s] || r2_marker_q[s];

    tcms_clock_gate u_a_gate (
        .clk_i    (clk_i),
        .en_i     (a_en[s]),
        .test_en_i(test_en_i),
        .clk_o    (a_clk[s])
    );

    tcms_pipe_reg #(
        .T(issue_t)
    ) u_a_issue (
        .clk_i(a_clk[s]),
        .en_i (a_en[s]),
        .d_i  (r2_issue[s]),
        .q_o  (a_issue[s])
    );

    tcms_pipe_reg #(
        .T(read_t)
    ) u_a_read (
        .clk_i(a_clk[s]),
        .en_i (r2_valid_q[s]),
        .d_i  (r2_read[s]),
        .q_o  (a_read_o[s])
    );

    always_comb begin
      a_issue_o[s]        = a_issue[s];
      a_issue_o[s].valid  = a_valid_q[s];
      a_issue_o[s].marker = a_marker_q[s];
    end
  end

  // Return the drain read one cycle later
  assign drain_sel = '{row: drain_rd_i.row, group: drain_rd_i.group};

  tcms_pipe_reg #(
      .T(drain_sel_t)
  ) u_drain_sel (
      .clk_i(clk_i),
      .en_i (drain_rd_i.valid),
      .d_i  (drain_sel),
      .q_o  (drain_sel_q)
  );

  always_comb begin
    drain_rdata_o = '0;
    for (int r = 0; r < NumRows; r++) begin
      for (int g = 0; g < BankGroups; g++) begin
        if (drain_sel_q.row == row_t'(r) && drain_sel_q.group == group_t'(g)) begin
          for (int i = 0; i < CountersPerBeat; i++) begin
            drain_rdata_o[i] = bank_drain_rdata[r][g*CountersPerBeat+i];
          end
        end
      end
    end
  end

  // Mark the regions that a commit changes and clear them for the drain
  always_comb begin
    touched_d = touched_q;
    if (touch_clr_i) begin
      for (int r = 0; r < NumRows; r++) begin
        if (touch_clr_row_i == row_t'(r)) begin
          touched_d[shadow_copy][r][touch_clr_region_i] = 1'b0;
        end
      end
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (commit_i[s].valid && !commit_i[s].fold) begin
        for (int r = 0; r < NumRows; r++) begin
          if (commit_i[s].changed[r]) begin
            touched_d[commit_i[s].copy][r][region_of(word_of(commit_i[s].tuple[r]),
                                                     commit_i[s].tuple[r][BankWidth-1:0])] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q <= '0;
    end else begin
      touched_q <= touched_d;
    end
  end

  assign touched_o = touched_q[shadow_copy];

  // Pipeline and port checks
  for (genvar s = 0; s < NumSlots; s++) begin : g_check
    `TCMS_ASSERT(IssueNotClearing_A, issue_i[s].valid || issue_i[s].marker |-> !clearing_q)
    `TCMS_ASSERT(MarkerNotValid_A, issue_i[s].marker |-> !issue_i[s].valid)
    `TCMS_ASSERT_KNOWN(IssueValidKnown_A, issue_i[s].valid)
    `TCMS_ASSERT_KNOWN(CommitValidKnown_A, commit_i[s].valid)
    if (s > 0) begin : g_upper
      `TCMS_ASSERT(MarkerSlotZero_A, !issue_i[s].marker)
      `TCMS_ASSERT(MarkerAlone_A, issue_i[0].marker |-> !issue_i[s].valid)
    end
  end

  `TCMS_ASSERT(DrainRowRange_A, drain_rd_i.valid |-> int'(drain_rd_i.row) < NumRows)
  `TCMS_ASSERT(DrainGroupRange_A, drain_rd_i.valid |-> int'(drain_rd_i.group) < BankGroups)
  `TCMS_ASSERT(
      DrainWriteRange_A,
      drain_wr_i.valid |-> int'(drain_wr_i.row) < NumRows && int'(drain_wr_i.group) < BankGroups)
  `TCMS_ASSERT(DrainNotClearing_A, drain_rd_i.valid || drain_wr_i.valid |-> !clearing_q)

  // Reset clear
  `TCMS_ASSERT(SweepInClear_A, sweep_q |-> clearing_q)
  `TCMS_ASSERT(SweepStarts_A, clearing_q && !sweep_q |=> sweep_q)
  `TCMS_ASSERT(SweepFromZero_A, clearing_q && !sweep_q |-> clear_addr_q == '0)
  `TCMS_ASSERT_KNOWN(SweepKnown_A, sweep_q)
  `TCMS_ASSERT(
      TouchClearRange_A,
      touch_clr_i |-> int'(touch_clr_row_i) < NumRows && int'(touch_clr_region_i) < RegionsPerRow)

endmodule

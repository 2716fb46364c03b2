// Cache tags, replacement order and flush

`include "tcms_assert.svh"

module tcms_sb_tags
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                test_en_i,
    // Lookups for the queue head
    input  tuple_t        [LookaheadDepth-1:0]                  lookup_tuple_i,
    input  tuple_banks_t  [LookaheadDepth-1:0]                  lookup_bank_i,
    output tuple_lookup_t [LookaheadDepth-1:0]                  lookup_o,
    // Decisions of the issue stage
    input  slot_rows_t    [      NumSlots-1:0]                  slot_rows_i,
    input  logic          [      NumSlots-1:0]                  writer_i,
    input  logic                                                marker_i,
    // Commit
    input  commit_t       [      NumSlots-1:0]                  commit_i,
    // Epoch and flush
    output logic                                                active_copy_o,
    output logic                                                flush_busy_o,
    output flush_wb_t     [       NumRows-1:0][BanksPerRow-1:0] flush_o,
    output logic                                                flush_done_o
);

  localparam way_t LastWay = way_t'(CacheWays - 1);

  typedef logic [CacheWays-1:0] way_mask_t;
  typedef logic [NumRows-1:0][BanksPerRow-1:0][CacheWays-1:0] line_bits_t;
  typedef word_t [NumRows-1:0][BanksPerRow-1:0][CacheWays-1:0] line_words_t;
  typedef age_t [NumRows-1:0][BanksPerRow-1:0] set_ages_t;
  typedef logic [NumRows-1:0][BanksPerRow-1:0] set_bits_t;

  // A set bit of the age vector marks the lower-numbered way of its pair
  // as the less recently used one.
  localparam age_t AgeReset = '1;

  line_bits_t  valid_q;
  line_bits_t  valid_d;
  line_bits_t  dirty_q;
  line_bits_t  dirty_d;
  line_bits_t  dirty_commit;
  line_bits_t  copy_q;
  line_bits_t  copy_d;
  line_words_t word_q;
  line_words_t word_d;
  set_bits_t   word_en;
  set_ages_t   age_q;
  set_ages_t   age_d;

  logic        active_copy_q;
  logic        marker_pending_q;
  logic        flush_active_q;
  way_t        flush_way_q;
  logic        flush_done_q;
  logic        commit_marker;

  // Pairwise age order
  function automatic logic is_older(age_t age, int unsigned first, int unsigned second);
    int unsigned bit_index;
    logic        older;
    bit_index = 0;
    older     = 1'b0;
    for (int unsigned i = 0; i < CacheWays; i++) begin
      for (int unsigned j = i + 1; j < CacheWays; j++) begin
        if (i == first && j == second) begin
          older = age[bit_index];
        end else if (i == second && j == first) begin
          older = !age[bit_index];
        end
        bit_index++;
      end
    end
    return older;
  endfunction

  // Move one way to the most recently used position
  function automatic age_t age_touch(age_t age, way_t way);
    int unsigned bit_index;
    age_t        touched;
    bit_index = 0;
    touched   = age;
    for (int unsigned i = 0; i < CacheWays; i++) begin
      for (int unsigned j = i + 1; j < CacheWays; j++) begin
        if (way == way_t'(i)) begin
          touched[bit_index] = 1'b0;
        end else if (way == way_t'(j)) begin
          touched[bit_index] = 1'b1;
        end
        bit_index++;
      end
    end
    return touched;
  endfunction

  // Count how many other ways a way is older than
  function automatic int unsigned older_count(age_t age, int unsigned way);
    int unsigned count;
    count = 0;
    for (int unsigned j = 0; j < CacheWays; j++) begin
      if (j != way && is_older(age, way, j)) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic way_t encode_way(way_mask_t mask);
    way_t way;
    way = '0;
    for (int unsigned w = 0; w < CacheWays; w++) begin
      if (mask[w]) begin
        way |= way_t'(w);
      end
    end
    return way;
  endfunction

  // Apply the commits of this cycle to the dirty bits
  always_comb begin
    dirty_commit = dirty_q;
    for (int s = 0; s < NumSlots; s++) begin
      for (int r = 0; r < NumRows; r++) begin
        for (int b = 0; b < BanksPerRow; b++) begin
          for (int w = 0; w < CacheWays; w++) begin
            if (commit_i[s].valid && !commit_i[s].fold
                && (commit_i[s].hit[r] || commit_i[s].alloc[r])
                && commit_i[s].tuple[r][BankWidth-1:0] == bank_t'(b)
                && commit_i[s].way[r] == way_t'(w)) begin
              dirty_commit[r][b][w] = commit_i[s].changed[r]
                                      || (dirty_q[r][b][w] && !commit_i[s].alloc[r]);
            end
          end
        end
      end
    end
  end

  // Next tag state
  always_comb begin
    valid_d = valid_q;
    dirty_d = dirty_commit;
    copy_d  = copy_q;
    word_d  = word_q;
    age_d   = age_q;

    // Invalidate old-copy lines of the flushed way
    if (flush_active_q) begin
      for (int r = 0; r < NumRows; r++) begin
        for (int b = 0; b < BanksPerRow; b++) begin
          for (int w = 0; w < CacheWays; w++) begin
            if (flush_way_q == way_t'(w) && copy_q[r][b][w] != active_copy_q) begin
              valid_d[r][b][w] = 1'b0;
            end
          end
        end
      end
    end

    // Allocate at issue, the new line keeps the least recently used position
    for (int s = 0; s < NumSlots; s++) begin
      for (int r = 0; r < NumRows; r++) begin
        for (int b = 0; b < BanksPerRow; b++) begin
          if (writer_i[s] && slot_rows_i[s].tuple[r][BankWidth-1:0] == bank_t'(b)) begin
            for (int w = 0; w < CacheWays; w++) begin
              if (slot_rows_i[s].alloc[r] && slot_rows_i[s].way[r] == way_t'(w)) begin
                valid_d[r][b][w] = 1'b1;
                dirty_d[r][b][w] = 1'b0;
                copy_d[r][b][w]  = active_copy_q;
                word_d[r][b][w]  = slot_rows_i[s].tuple[r][IndexWidth-1:BankWidth];
              end
            end
            if (slot_rows_i[s].hit[r]) begin
              age_d[r][b] = age_touch(age_q[r][b], slot_rows_i[s].way[r]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      copy_q  <= '0;
      age_q   <= {(NumRows * BanksPerRow) {AgeReset}};
    end else begin
      valid_q <= valid_d;
      dirty_q <= dirty_d;
      copy_q  <= copy_d;
      age_q   <= age_d;
    end
  end

  // Clock the tag words of a set only when an issue allocates in it
  for (genvar r = 0; r < NumRows; r++) begin : g_word_row
    for (genvar b = 0; b < BanksPerRow; b++) begin : g_word_set
      logic word_clk;
      word_t [CacheWays-1:0] set_word_q;

      always_comb begin
        word_en[r][b] = 1'b0;
        for (int s = 0; s < NumSlots; s++) begin
          word_en[r][b] |= writer_i[s] && slot_rows_i[s].alloc[r]
                           && slot_rows_i[s].tuple[r][BankWidth-1:0] == bank_t'(b);
        end
      end

      tcms_clock_gate u_word_gate (
          .clk_i    (clk_i),
          .en_i     (word_en[r][b]),
          .test_en_i(test_en_i),
          .clk_o    (word_clk)
      );

      always_ff @(posedge word_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          set_word_q <= '0;
        end else if (word_en[r][b]) begin
          set_word_q <= word_d[r][b];
        end
      end

      assign word_q[r][b] = set_word_q;

      `TCMS_ASSERT(WordUnderEnable_A, word_d[r][b] != word_q[r][b] |-> word_en[r][b])
    end
  end

  // Look up the head candidates
  for (genvar j = 0; j < LookaheadDepth; j++) begin : g_lookup
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      word_t                     word;
      age_t                      age;
      way_mask_t                 set_valid;
      way_mask_t                 set_dirty;
      way_mask_t                 set_copy;
      word_t     [CacheWays-1:0] set_word;
      way_mask_t                 hit_mask;
      way_mask_t                 lru_mask;
      way_mask_t                 next_mask;
      line_t     [CacheWays-1:0] line;

      assign word = lookup_tuple_i[j][r][IndexWidth-1:BankWidth];

      // Read the set through the one-hot bank select
      always_comb begin
        set_valid = '0;
        set_dirty = '0;
        set_copy  = '0;
        set_word  = '0;
        age       = '0;
        for (int b = 0; b < BanksPerRow; b++) begin
          if (lookup_bank_i[j][r][b]) begin
            set_valid |= valid_q[r][b];
            set_dirty |= dirty_commit[r][b];
            set_copy |= copy_q[r][b];
            set_word |= word_q[r][b];
            age |= age_q[r][b];
          end
        end
      end

      // Compare the words of the set
      for (genvar w = 0; w < CacheWays; w++) begin : g_way
        assign line[w].way = way_t'(w);
        assign line[w].valid = set_valid[w];
        assign line[w].dirty = set_dirty[w];
        assign line[w].blocked = set_valid[w] && set_copy[w] != active_copy_q;
        assign line[w].word = set_word[w];
        assign hit_mask[w] = set_valid[w] && set_copy[w] == active_copy_q && set_word[w] == word;
        assign lru_mask[w] = older_count(age, w) == CacheWays - 1;
        if (CacheWays > 1) begin : g_next
          assign next_mask[w] = older_count(age, w) == CacheWays - 2;
        end else begin : g_single
          assign next_mask[w] = 1'b1;
        end
      end

      // Select the two oldest lines
      always_comb begin
        lookup_o[j][r].hit     = |hit_mask;
        lookup_o[j][r].hit_way = encode_way(hit_mask);
        lookup_o[j][r].lru     = '0;
        lookup_o[j][r].next    = '0;
        for (int w = 0; w < CacheWays; w++) begin
          if (lru_mask[w]) begin
            lookup_o[j][r].lru = line[w];
          end
          if (next_mask[w]) begin
            lookup_o[j][r].next = line[w];
          end
        end
      end

      // Entries not yet loaded hold no decoded bank
      `TCMS_ASSERT(HitOneWay_A, $onehot(lookup_bank_i[j][r]) |-> $onehot0(hit_mask))
      `TCMS_ASSERT(LruOneWay_A, $onehot(lookup_bank_i[j][r]) |-> $onehot(lru_mask))
      `TCMS_ASSERT(NextOneWay_A, $onehot(lookup_bank_i[j][r]) |-> $onehot(next_mask))
    end
  end

  // Flip the copy at the marker, flush once it commits
  assign commit_marker = commit_i[0].marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_copy_q    <= 1'b0;
      marker_pending_q <= 1'b0;
      flush_active_q   <= 1'b0;
      flush_way_q      <= '0;
      flush_done_q     <= 1'b0;
    end else begin
      flush_done_q <= 1'b0;
      if (marker_i) begin
        active_copy_q    <= !active_copy_q;
        marker_pending_q <= 1'b1;
      end
      if (commit_marker) begin
        flush_active_q <= 1'b1;
        flush_way_q    <= '0;
      end else if (flush_active_q) begin
        if (flush_way_q == LastWay) begin
          flush_active_q   <= 1'b0;
          flush_done_q     <= 1'b1;
          marker_pending_q <= 1'b0;
        end else begin
          flush_way_q <= flush_way_q + way_t'(1);
        end
      end
    end
  end

  // Write back the dirty old-copy lines of one way in every bank
  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int b = 0; b < BanksPerRow; b++) begin
        flush_o[r][b] = '0;
        flush_o[r][b].way = flush_way_q;
        for (int w = 0; w < CacheWays; w++) begin
          if (flush_way_q == way_t'(w)) begin
            flush_o[r][b].valid = flush_active_q && valid_q[r][b][w] && dirty_q[r][b][w]
                                  && copy_q[r][b][w] != active_copy_q;
            flush_o[r][b].word = word_q[r][b][w];
          end
        end
      end
    end
  end

  assign active_copy_o = active_copy_q;
  assign flush_busy_o  = marker_pending_q;
  assign flush_done_o  = flush_done_q;

  // Lines of the other copy live only between a marker and its flush
  logic stale_line;
  always_comb begin
    stale_line = 1'b0;
    for (int r = 0; r < NumRows; r++) begin
      for (int b = 0; b < BanksPerRow; b++) begin
        for (int w = 0; w < CacheWays; w++) begin
          stale_line |= valid_q[r][b][w] && copy_q[r][b][w] != active_copy_q;
        end
      end
    end
  end

  `TCMS_ASSERT(NoStaleLineAfterFlush_A, stale_line |-> marker_pending_q)
  `TCMS_ASSERT(MarkerNotPending_A, marker_i |-> !marker_pending_q)
  `TCMS_ASSERT(MarkerCommitPending_A, commit_marker |-> marker_pending_q && !flush_active_q)
  `TCMS_ASSERT(FlushDoneOnce_A, flush_done_q |-> !flush_active_q)

  // Issue decisions agree with the tag state they act on
  for (genvar s = 0; s < NumSlots; s++) begin : g_check_slot
    for (genvar r = 0; r < NumRows; r++) begin : g_check_row
      bank_t     bank;
      word_t     word;
      way_t      way;
      way_mask_t present;
      logic      line_valid;
      logic      line_dirty;
      logic      line_copy;
      word_t     line_word;
      logic      issue_row;

      assign bank      = slot_rows_i[s].tuple[r][BankWidth-1:0];
      assign word      = slot_rows_i[s].tuple[r][IndexWidth-1:BankWidth];
      assign way       = slot_rows_i[s].way[r];
      assign issue_row = writer_i[s];

      always_comb begin
        line_valid = 1'b0;
        line_dirty = 1'b0;
        line_copy  = 1'b0;
        line_word  = '0;
        for (int w = 0; w < CacheWays; w++) begin
          if (way == way_t'(w)) begin
            line_valid = valid_q[r][bank][w];
            line_dirty = dirty_q[r][bank][w];
            line_copy  = copy_q[r][bank][w];
            line_word  = word_q[r][bank][w];
          end
        end
      end

      for (genvar w = 0; w < CacheWays; w++) begin : g_present
        assign present[w] = valid_q[r][bank][w] && copy_q[r][bank][w] == active_copy_q
                            && word_q[r][bank][w] == word;
      end

      `TCMS_ASSERT(HitMatchesTag_A,
                   issue_row && slot_rows_i[s].hit[r] |-> line_valid && line_word == word
                                                          && line_copy == active_copy_q)
      `TCMS_ASSERT(MissMatchesTag_A, issue_row && !slot_rows_i[s].hit[r] |-> present == '0)
      `TCMS_ASSERT(AllocAtLru_A,
                   issue_row && slot_rows_i[s].alloc[r] |-> older_count(
                       age_q[r][bank], int'(way)
                   ) == CacheWays - 1)
      `TCMS_ASSERT(
          AllocNotStale_A,
          issue_row && slot_rows_i[s].alloc[r] |-> !(line_valid && line_copy != active_copy_q))
      `TCMS_ASSERT(VictimMatchesTag_A,
                   issue_row && slot_rows_i[s].alloc[r]
                   |-> slot_rows_i[s].victim_wb[r] == (line_valid && line_dirty)
                       && (!slot_rows_i[s].victim_wb[r] || slot_rows_i[s].victim_word[r]
                           == line_word))
    end
  end

  // A committing update still owns its line
  for (genvar s = 0; s < NumSlots; s++) begin : g_check_commit
    for (genvar r = 0; r < NumRows; r++) begin : g_row
      bank_t bank;
      way_t  way;
      assign bank = commit_i[s].tuple[r][BankWidth-1:0];
      assign way  = commit_i[s].way[r];
      `TCMS_ASSERT(CommitOwnsLine_A,
                   commit_i[s].valid && !commit_i[s].fold
                   && (commit_i[s].hit[r] || commit_i[s].alloc[r])
                   |-> valid_q[r][bank][way] && copy_q[r][bank][way] == commit_i[s].copy
                       && word_q[r][bank][way] == commit_i[s].tuple[r][IndexWidth-1:BankWidth])
    end
  end

endmodule

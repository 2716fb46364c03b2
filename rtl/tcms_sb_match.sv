// Match stage of the scoreboard

`include "tcms_assert.svh"

module tcms_sb_match
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::*;
(
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             test_en_i,
    // Queue head and its tag lookups
    input  iq_entry_t     [LookaheadDepth-1:0]               window_i,
    input  window_count_t                                    window_count_i,
    input  tuple_lookup_t [LookaheadDepth-1:0]               lookup_i,
    // In-flight records, index 0 issued one cycle ago
    input  record_t       [   RecordDepth-1:0][NumSlots-1:0] record_i,
    input  record_flags_t [   RecordDepth-1:0][NumSlots-1:0] record_flags_i,
    input  logic                                             active_copy_i,
    // Decisions of the issue stage in this cycle
    input  slot_rows_t    [      NumSlots-1:0]               slot_rows_i,
    input  logic          [      NumSlots-1:0]               writer_i,
    input  logic                                             marker_i,
    input  slot_count_t                                      take_i,
    // Match results for the next cycle's candidates
    output match_t        [      NumSlots-1:0]               match_o,
    output logic          [      NumSlots-1:0]               match_valid_o
);

  // The record that will have issued four cycles before the candidate
  localparam int unsigned ClashRecord = FarDepth - 1;

  match_t [LookaheadDepth-1:0] candidate;
  match_t [      NumSlots-1:0] match_d;
  logic   [      NumSlots-1:0] match_valid_d;
  logic   [      NumSlots-1:0] match_valid_q;

  function automatic pair_t pair_of(word_t word);
    return pair_t'({1'b0, word} >> 1);
  endfunction

  function automatic fwd_stage_e far_stage(int unsigned distance);
    case (distance)
      0:       return FwdC;
      1:       return FwdH1;
      default: return FwdH2;
    endcase
  endfunction

  for (genvar j = 0; j < LookaheadDepth; j++) begin : g_cand
    tuple_t                                                   tuple;
    logic                                                     is_marker;
    tuple_lookup_t                                            look;

    // Against the records that reach distances two to four
    logic          [ FarDepth-1:0][NumSlots-1:0][NumRows-1:0] far_direct;
    logic          [ FarDepth-1:0][NumSlots-1:0][NumRows-1:0] far_victim;
    logic          [ FarDepth-1:0][NumSlots-1:0]              far_full;
    logic                                                     far_fold;
    logic          [SlotWidth-1:0]                            far_slot;
    fwd_sel_t      [  NumRows-1:0]                            far_fwd;
    logic          [  NumRows-1:0]                            lru_busy;
    logic          [  NumRows-1:0]                            next_busy;
    logic          [  NumRows-1:0]                            clash_row;

    // Against the slots issuing in this cycle
    logic          [ NumSlots-1:0]                            near_touch;
    logic          [ NumSlots-1:0]                            near_full;
    logic          [  NumRows-1:0][NumSlots-1:0]              near_kill_hit;
    logic          [  NumRows-1:0][NumSlots-1:0]              near_lru_busy;
    logic          [  NumRows-1:0][NumSlots-1:0]              near_next_busy;
    logic          [  NumRows-1:0][NumSlots-1:0]              near_use_next;

    // Against the entry ahead
    logic                                                     pair_share;
    logic                                                     pair_full;
    logic                                                     pair_bank;

    assign tuple     = window_i[j].tuple;
    assign is_marker = window_i[j].marker;
    assign look      = lookup_i[j];

    // Compare indices and victims of the far records
    always_comb begin
      for (int d = 0; d < FarDepth; d++) begin
        for (int s = 0; s < NumSlots; s++) begin
          logic active;
          active = record_flags_i[d][s].writer && record_i[d][s].copy == active_copy_i
                   && !is_marker;
          far_full[d][s] = active;
          for (int r = 0; r < NumRows; r++) begin
            far_direct[d][s][r] = active && record_i[d][s].tuple[r] == tuple[r];
            far_victim[d][s][r] = active && record_i[d][s].victim_wb[r]
                                  && record_i[d][s].tuple[r][BankWidth-1:0] == tuple[r][BankWidth-1:0]
                                  && record_i[d][s].victim_word[r] == tuple[r][IndexWidth-1:BankWidth];
            far_full[d][s] &= record_i[d][s].tuple[r] == tuple[r];
          end
        end
      end
    end

    // Pick the youngest far toucher and each row's youngest writer
    always_comb begin
      logic               found;
      logic [NumRows-1:0] row_found;
      found     = 1'b0;
      row_found = '0;
      far_fold  = 1'b0;
      far_slot  = '0;
      far_fwd   = '0;
      for (int d = 0; d < FarDepth; d++) begin
        for (int k = 0; k < NumSlots; k++) begin
          int s;
          s = NumSlots - 1 - k;
          if (!found && |(far_direct[d][s] | far_victim[d][s])) begin
            found    = 1'b1;
            far_fold = d == 0 && far_full[d][s];
            far_slot = SlotWidth'(s);
          end
          for (int r = 0; r < NumRows; r++) begin
            if (!row_found[r] && (far_direct[d][s][r] || far_victim[d][s][r])) begin
              row_found[r]      = 1'b1;
              far_fwd[r].stage  = far_stage(d);
              far_fwd[r].slot   = SlotWidth'(s);
              far_fwd[r].victim = far_victim[d][s][r];
            end
          end
        end
      end
    end

    // Find macro writes at C that meet this candidate's R1 read of the same
    // pair word. The tile cannot read and write one word on an edge, and a
    // distance of four is the only one where the two coincide.
    always_comb begin
      for (int r = 0; r < NumRows; r++) begin
        pair_t read_pair;
        read_pair    = pair_of(tuple[r][IndexWidth-1:BankWidth]);
        clash_row[r] = 1'b0;
        for (int s = 0; s < NumSlots; s++) begin
          logic  active;
          logic  bypass;
          pair_t bypass_pair;
          pair_t victim_pair;
          active = record_flags_i[ClashRecord][s].writer
                   && record_i[ClashRecord][s].copy == active_copy_i && !is_marker
                   && record_i[ClashRecord][s].tuple[r][BankWidth-1:0] == tuple[r][BankWidth-1:0];
          bypass = !record_i[ClashRecord][s].target[r];
          bypass_pair = pair_of(record_i[ClashRecord][s].tuple[r][IndexWidth-1:BankWidth]);
          victim_pair = pair_of(record_i[ClashRecord][s].victim_word[r]);
          clash_row[r] |= active && ((bypass && bypass_pair == read_pair)
                                     || (record_i[ClashRecord][s].victim_wb[r]
                                         && victim_pair == read_pair));
        end
      end
    end

    // Mark the ways targeted by every in-flight record
    always_comb begin
      for (int r = 0; r < NumRows; r++) begin
        lru_busy[r]  = 1'b0;
        next_busy[r] = 1'b0;
        for (int d = 0; d < RecordDepth; d++) begin
          for (int s = 0; s < NumSlots; s++) begin
            if (record_flags_i[d][s].writer && record_i[d][s].target[r]
                && record_i[d][s].tuple[r][BankWidth-1:0] == tuple[r][BankWidth-1:0]) begin
              lru_busy[r] |= record_i[d][s].way[r] == look[r].lru.way;
              next_busy[r] |= record_i[d][s].way[r] == look[r].next.way;
            end
          end
        end
      end
    end

    // Prepare the effects of the older slots issuing now
    always_comb begin
      for (int s = 0; s < NumSlots; s++) begin
        logic       [NumRows-1:0] same_index;
        logic       [NumRows-1:0] same_bank;
        logic       [NumRows-1:0] victim;
        slot_rows_t               older;
        older = slot_rows_i[s];
        for (int r = 0; r < NumRows; r++) begin
          same_index[r] = older.tuple[r] == tuple[r];
          same_bank[r] = older.tuple[r][BankWidth-1:0] == tuple[r][BankWidth-1:0];
          victim[r]     = older.victim_wb[r] && same_bank[r]
                          && older.victim_word[r] == tuple[r][IndexWidth-1:BankWidth];
          near_kill_hit[r][s]  = s < j && same_bank[r] && older.alloc[r]
                                 && older.way[r] == look[r].hit_way;
          near_lru_busy[r][s]  = s < j && same_bank[r] && (older.hit[r] || older.alloc[r])
                                 && older.way[r] == look[r].lru.way;
          near_next_busy[r][s] = s < j && same_bank[r] && (older.hit[r] || older.alloc[r])
                                 && older.way[r] == look[r].next.way;
          near_use_next[r][s]  = s < j && same_bank[r] && older.hit[r]
                                 && older.way[r] == look[r].lru.way && CacheWays > 1;
        end
        near_touch[s] = s < j && !is_marker && |(same_index | victim);
        near_full[s]  = s < j && !is_marker && &same_index;
      end
    end

    // Compare with the entry ahead, the slot 0 partner if this one lands in slot 1
    if (j > 0) begin : g_pair
      tuple_t               partner;
      logic   [NumRows-1:0] same_index;
      logic   [NumRows-1:0] same_bank;
      logic                 both;
      assign partner = window_i[j-1].tuple;
      assign both    = !is_marker && !window_i[j-1].marker;
      for (genvar r = 0; r < NumRows; r++) begin : g_row
        assign same_index[r] = partner[r] == tuple[r];
        assign same_bank[r]  = partner[r][BankWidth-1:0] == tuple[r][BankWidth-1:0];
      end
      assign pair_share = both && |same_index;
      assign pair_full  = both && &same_index;
      assign pair_bank  = both && |same_bank;
    end else begin : g_first
      assign pair_share = 1'b0;
      assign pair_full  = 1'b0;
      assign pair_bank  = 1'b0;
    end

    // Apply this cycle's decisions. A marker hides every older update and
    // every cached line, because all valid lines hold the old copy then.
    always_comb begin
      candidate[j] = '0;
      for (int r = 0; r < NumRows; r++) begin
        row_match_t row;
        row = '0;
        row.hit = look[r].hit && !marker_i && !(|(writer_i & near_kill_hit[r]));
        row.hit_way = look[r].hit_way;
        row.lru = look[r].lru;
        row.lru.blocked = look[r].lru.blocked || (marker_i && look[r].lru.valid);
        row.next = look[r].next;
        row.next.blocked = look[r].next.blocked || (marker_i && look[r].next.valid);
        row.lru_busy = lru_busy[r] || |(writer_i & near_lru_busy[r]);
        row.next_busy = next_busy[r] || |(writer_i & near_next_busy[r]);
        row.use_next = |(writer_i & near_use_next[r]);
        row.fwd = marker_i ? '0 : far_fwd[r];
        candidate[j].row[r] = row;
        // Hits and forwarded rows skip the macro read
        candidate[j].write_clash |= clash_row[r] && !marker_i && !row.hit
                                    && row.fwd.stage == FwdNone;
      end
      candidate[j].near_share = writer_i & near_touch;
      candidate[j].near_full  = writer_i & near_full;
      candidate[j].far_fold   = far_fold && !marker_i;
      candidate[j].far_slot   = far_slot;
      candidate[j].pair_share = pair_share;
      candidate[j].pair_full  = pair_full;
      candidate[j].pair_bank  = pair_bank;
    end
  end

  // Shift by the entries taken this cycle
  always_comb begin
    for (int p = 0; p < NumSlots; p++) begin
      match_d[p]       = candidate[p];
      match_valid_d[p] = window_count_t'(p) < window_count_i;
      for (int t = 1; t <= NumSlots; t++) begin
        if (take_i == slot_count_t'(t)) begin
          match_d[p]       = candidate[p+t];
          match_valid_d[p] = window_count_t'(p + t) < window_count_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_valid_q <= '0;
    end else begin
      match_valid_q <= match_valid_d;
    end
  end

  for (genvar p = 0; p < NumSlots; p++) begin : g_reg
    logic match_clk;

    tcms_clock_gate u_match_gate (
        .clk_i    (clk_i),
        .en_i     (match_valid_d[p]),
        .test_en_i(test_en_i),
        .clk_o    (match_clk)
    );

    tcms_pipe_reg #(
        .T(match_t)
    ) u_match (
        .clk_i(match_clk),
        .en_i (match_valid_d[p]),
        .d_i  (match_d[p]),
        .q_o  (match_o[p])
    );
  end

  assign match_valid_o = match_valid_q;

  `TCMS_ASSERT(TakeInRange_A, take_i <= slot_count_t'(NumSlots))

endmodule

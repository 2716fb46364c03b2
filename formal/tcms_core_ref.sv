// Sequential model of the update core

module tcms_core_ref
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    parameter int unsigned TagWidth = 32
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Core ports
    input  hash_beat_t                                     beat_i,
    input  logic                                           result_marker_i,
    input  logic       [       NumSlots-1:0]               result_valid_i,
    // Updates and the marker at stage A
    input  logic       [       NumSlots-1:0]               a_used_i,
    input  logic       [        SlotWidth:0]               credit_return_i,
    input  logic                                           flush_done_i,
    input  logic                                           clearing_i,
    input  drain_rd_t                                      drain_rd_i,
    input  drain_wr_t                                      drain_wr_i,
    // Expected entry of each result slot
    output logic       [       NumSlots-1:0]               slot_used_o,
    output logic       [       NumSlots-1:0]               slot_present_o,
    output logic       [       NumSlots-1:0]               slot_marker_o,
    output logic       [       NumSlots-1:0][TagWidth-1:0] slot_tag_o,
    output counter_t   [       NumSlots-1:0]               slot_value_o,
    // Counters each update at stage A must see before it applies its weight
    output counter_t   [       NumSlots-1:0][ NumRows-1:0] a_old_o,
    // Epochs as the results show them
    output logic       [       TagWidth-1:0]               result_tag_o,
    output logic       [               31:0]               returned_o,
    output logic                                           copy_o,
    output logic       [               31:0]               pending_o,
    output logic       [               31:0]               flush_owed_o,
    output logic       [               31:0]               held_o,
    // Drain read expected in this cycle
    output logic                                           drain_check_o,
    output counter_t   [CountersPerBeat-1:0][         1:0] drain_expect_o,
    // Waiting times
    output logic       [               31:0]               head_age_o,
    output logic       [               31:0]               flush_age_o,
    output logic                                           overflow_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned ExpectDepth = 1 << $clog2(
      IssueQueueDepth + ReportFifoDepth + 4 * NumSlots + 2
  );
  localparam int unsigned PtrWidth = $clog2(ExpectDepth);

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [PtrWidth:0] fill_t;
  typedef logic [31:0] count_t;

  typedef struct packed {
    logic                   marker;
    tag_t                   tag;
    counter_t               value;
    counter_t [NumRows-1:0] old;
  } entry_t;

  // Counters of both copies and the epoch at intake
  counter_t                                    count_q        [     Copies] [NumRows][RowCounters];
  logic                                        copy_q;
  tag_t                                        push_tag_q;
  count_t                                      pushed_q;
  count_t                                      pending_q;

  // Expected results in acceptance order
  entry_t                                      entry_q        [ExpectDepth];
  ptr_t                                        write_ptr_q;
  ptr_t                                        read_ptr_q;
  ptr_t                                        a_ptr_q;
  fill_t                                       fill_q;

  // Epoch and credits at the result port
  tag_t                                        result_tag_q;
  count_t                                      returned_q;
  count_t                                      flush_owed_q;
  count_t                                      held_q;
  count_t                                      head_age_q;
  count_t                                      flush_age_q;
  logic                                        drain_check_q;
  counter_t [CountersPerBeat-1:0][        1:0] drain_expect_q;

  // Intake of this cycle
  counter_t [       NumLanes-1:0][NumRows-1:0] lane_new;
  counter_t [       NumLanes-1:0]              lane_estimate;
  counter_t [       NumLanes-1:0][NumRows-1:0] lane_old;
  ptr_t     [       NumLanes-1:0]              lane_position;
  fill_t                                       push_count;

  // Results of this cycle
  ptr_t     [       NumSlots-1:0]              slot_position;
  fill_t                                       pop_count;
  fill_t                                       a_count;
  count_t                                      updates_out;
  counter_t [CountersPerBeat-1:0][        1:0] drain_expect_d;

  function automatic counter_t sat_add(counter_t base, weight_t weight);
    logic [CounterWidth:0] sum;
    sum = {1'b0, base} + (CounterWidth + 1)'(weight);
    return sum[CounterWidth] ? CounterMax : sum[CounterWidth-1:0];
  endfunction

  // Counter index of one half of a drained pair word
  function automatic index_t drain_index(group_t group, pair_t pair, int unsigned lane,
                                         int unsigned half);
    int unsigned word;
    int unsigned bank;
    word = 2 * int'(pair) + half;
    bank = int'(group) * CountersPerBeat + lane;
    return index_t'(word * BanksPerRow + bank);
  endfunction

  // Apply the lanes in order, so that lane 1 sees the writes of lane 0
  always_comb begin
    counter_t [NumLanes-1:0][NumRows-1:0] old_count;
    counter_t [NumLanes-1:0][NumRows-1:0] new_count;
    counter_t [NumLanes-1:0]              estimate;
    new_count = '0;
    for (int l = 0; l < NumLanes; l++) begin
      counter_t minimum;
      for (int r = 0; r < NumRows; r++) begin
        old_count[l][r] = count_q[copy_q][r][beat_i.tuple[l][r]];
        for (int k = 0; k < l; k++) begin
          if (beat_i.valid[k] && beat_i.tuple[k][r] == beat_i.tuple[l][r]) begin
            old_count[l][r] = new_count[k][r];
          end
        end
      end
      minimum = old_count[l][0];
      for (int r = 1; r < NumRows; r++) begin
        if (old_count[l][r] < minimum) begin
          minimum = old_count[l][r];
        end
      end
      estimate[l] = sat_add(minimum, beat_i.weight[l]);
      for (int r = 0; r < NumRows; r++) begin
        new_count[l][r] = old_count[l][r] > estimate[l] ? old_count[l][r] : estimate[l];
      end
    end
    lane_new      = new_count;
    lane_estimate = estimate;
    lane_old      = old_count;
  end

  // Place the pushed entries in lane order
  always_comb begin
    push_count = '0;
    for (int l = 0; l < NumLanes; l++) begin
      lane_position[l] = ptr_t'(push_count);
      if (!beat_i.marker && beat_i.valid[l]) begin
        push_count++;
      end
    end
    if (beat_i.marker) begin
      push_count = fill_t'(1);
    end
  end

  // Match the result slots to the oldest entries, a marker first
  always_comb begin
    pop_count   = '0;
    updates_out = '0;
    for (int s = 0; s < NumSlots; s++) begin
      slot_used_o[s]    = result_valid_i[s] || (s == 0 && result_marker_i);
      slot_position[s]  = ptr_t'(pop_count);
      slot_present_o[s] = fill_q > pop_count;
      slot_marker_o[s]  = entry_q[read_ptr_q+slot_position[s]].marker;
      slot_tag_o[s]     = entry_q[read_ptr_q+slot_position[s]].tag;
      slot_value_o[s]   = entry_q[read_ptr_q+slot_position[s]].value;
      if (slot_used_o[s]) begin
        pop_count++;
      end
      if (result_valid_i[s]) begin
        updates_out++;
      end
    end
  end

  // Match the slots at stage A to their entries the same way
  always_comb begin
    a_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      a_old_o[s] = entry_q[a_ptr_q+ptr_t'(a_count)].old;
      if (a_used_i[s]) begin
        a_count++;
      end
    end
  end

  // Read the shadow copy as the drain sees it
  always_comb begin
    for (int i = 0; i < CountersPerBeat; i++) begin
      for (int h = 0; h < 2; h++) begin
        drain_expect_d[i][h] =
            count_q[!copy_q][drain_rd_i.row][drain_index(drain_rd_i.group, drain_rd_i.pair, i, h)];
      end
    end
  end

  // Update the counters and clear the halves that the drain writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < Copies; c++) begin
        for (int r = 0; r < NumRows; r++) begin
          for (int i = 0; i < RowCounters; i++) begin
            count_q[c][r][i] <= '0;
          end
        end
      end
    end else begin
      if (!beat_i.marker) begin
        for (int l = 0; l < NumLanes; l++) begin
          if (beat_i.valid[l]) begin
            for (int r = 0; r < NumRows; r++) begin
              count_q[copy_q][r][beat_i.tuple[l][r]] <= lane_new[l][r];
            end
          end
        end
      end
      if (drain_wr_i.valid) begin
        for (int i = 0; i < CountersPerBeat; i++) begin
          for (int h = 0; h < 2; h++) begin
            if (drain_wr_i.mask[i][h]) begin
              count_q[!copy_q][drain_wr_i.row][drain_index(drain_wr_i.group, drain_wr_i.pair, i, h)]
                  <= '0;
            end
          end
        end
      end
    end
  end

  // Queue the expected results. A marker's entry holds the number of updates of its epoch, cut
  // to the counter width.
  always_ff @(posedge clk_i) begin
    if (beat_i.marker) begin
      entry_q[write_ptr_q] <= '{marker: 1'b1, tag: push_tag_q, value: pushed_q, old: '0};
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        if (beat_i.valid[l]) begin
          entry_q[write_ptr_q+lane_position[l]] <= '{
              marker: 1'b0,
              tag: push_tag_q,
              value: lane_estimate[l],
              old: lane_old[l]
          };
        end
      end
    end
  end

  // Track epochs, credits and waiting times
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q        <= 1'b0;
      push_tag_q    <= '0;
      pushed_q      <= '0;
      pending_q     <= '0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      a_ptr_q       <= '0;
      fill_q        <= '0;
      result_tag_q  <= '0;
      returned_q    <= '0;
      flush_owed_q  <= '0;
      held_q        <= '0;
      head_age_q    <= '0;
      flush_age_q   <= '0;
      drain_check_q <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_q + ptr_t'(push_count);
      read_ptr_q  <= read_ptr_q + ptr_t'(pop_count);
      a_ptr_q     <= a_ptr_q + ptr_t'(a_count);
      fill_q      <= fill_q + push_count - pop_count;

      if (beat_i.marker) begin
        copy_q     <= !copy_q;
        push_tag_q <= push_tag_q + tag_t'(1);
        pushed_q   <= '0;
      end else begin
        pushed_q <= pushed_q + count_t'(push_count);
      end
      pending_q <= pending_q + count_t'(beat_i.marker) - count_t'(flush_done_i);

      if (result_marker_i) begin
        result_tag_q <= result_tag_q + tag_t'(1);
        returned_q   <= updates_out;
      end else begin
        returned_q <= returned_q + updates_out;
      end
      flush_owed_q <= flush_owed_q + count_t'(result_marker_i) - count_t'(flush_done_i);
      held_q       <= held_q + updates_out - count_t'(credit_return_i);

      // Count only cycles in which the caller holds no credit and the clear is over
      if (fill_q == '0 || pop_count != '0) begin
        head_age_q <= '0;
      end else if (held_q == '0 && !clearing_i) begin
        head_age_q <= head_age_q + 1;
      end

      if (flush_owed_q == '0 || flush_done_i) begin
        flush_age_q <= '0;
      end else begin
        flush_age_q <= flush_age_q + 1;
      end

      drain_check_q <= drain_rd_i.valid;
    end
  end

  // Hold the expected drain data
  always_ff @(posedge clk_i) begin
    if (drain_rd_i.valid) begin
      drain_expect_q <= drain_expect_d;
    end
  end

  assign result_tag_o   = result_tag_q;
  assign returned_o     = returned_q;
  assign copy_o         = copy_q;
  assign pending_o      = pending_q;
  assign flush_owed_o   = flush_owed_q;
  assign held_o         = held_q;
  assign drain_check_o  = drain_check_q;
  assign drain_expect_o = drain_expect_q;
  assign head_age_o     = head_age_q;
  assign flush_age_o    = flush_age_q;
  assign overflow_o     = 32'(fill_q) + 32'(push_count) > ExpectDepth;

endmodule

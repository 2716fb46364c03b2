// Heavy-hitter reporter

`include "tcms_assert.svh"

module tcms_reporter
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     test_en_i,
    // Results from the update core, slot 0 older
    input  result_t                  result_i,
    // Key FIFO heads in acceptance order
    input  key_t                     key_head_i     [2],
    input  logic       [        1:0] key_valid_i,
    output logic       [        1:0] key_pop_o,
    // Only the threshold of the staged set is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_cfg_t               epoch_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     cfg_load_i,
    // Epoch number of the epoch manager, read only by a check
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_t                   epoch_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Report credits to the core and marker handshake
    output logic       [SlotWidth:0] credit_return_o,
    output logic                     marker_seen_o,
    // Report stream
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output report_t                  m_axis_tdata_o,
    // Events and status
    output logic       [SlotWidth:0] report_event_o,
    output logic       [SlotWidth:0] evict_event_o,
    output logic                     busy_o
);

  localparam int unsigned EntryWidth = $clog2(FilterEntries);
  localparam int unsigned EventWidth = SlotWidth + 1;
  localparam int unsigned CreditWidth = $clog2(ReportFifoDepth + 1) + 1;
  localparam int unsigned FifoCountWidth = $clog2(ReportFifoDepth) + 1;
  localparam int unsigned ReportKeyWidth = 128;
  localparam int unsigned FlopLimitBits = 4096;
  localparam bit ReportTiles = ReportFifoDepth * ReportWidth > FlopLimitBits;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [FilterEntries-1:0] entry_mask_t;
  typedef logic [EventWidth-1:0] event_count_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [FifoCountWidth-1:0] fifo_count_t;

  // Lookup stage record: the candidates of one result
  typedef struct packed {
    key_t [NumSlots-1:0]     key;
    counter_t [NumSlots-1:0] estimate;
  } lookup_t;

  // Decide stage record: the lookup record with its compare results
  typedef struct packed {
    key_t [NumSlots-1:0]               key;
    counter_t [NumSlots-1:0]           estimate;
    entry_mask_t [NumSlots-1:0]        match;
    logic [NumSlots-1:0][NumSlots-1:0] recent;
    logic [NumSlots-1:0][NumSlots-1:0] same;
  } decide_t;

  // Next filter position in insertion order
  function automatic entry_t next_entry(entry_t entry);
    if (entry == entry_t'(FilterEntries - 1)) begin
      return '0;
    end
    return entry + entry_t'(1);
  endfunction

  // Occupied entries for a write position and full flag
  function automatic entry_mask_t occupied(entry_t position, logic full);
    entry_mask_t mask;
    for (int unsigned entry = 0; entry < FilterEntries; entry++) begin
      mask[entry] = full || entry < 32'(position);
    end
    return mask;
  endfunction

  // Threshold and epoch
  counter_t                    threshold_q;
  epoch_t                      epoch_q;

  // Lookup stage
  logic         [NumSlots-1:0] in_candidate;
  lookup_t                     in_lookup;
  logic         [NumSlots-1:0] lookup_valid_q;
  logic         [NumSlots-1:0] lookup_candidate_q;
  logic                        lookup_marker_q;
  lookup_t                     lookup_q;
  logic                        lookup_en;
  logic                        lookup_clk;
  decide_t                     lookup_result;

  // Decide stage
  logic         [NumSlots-1:0] decide_valid_q;
  logic         [NumSlots-1:0] decide_candidate_q;
  logic                        decide_marker_q;
  decide_t                     decide_q;
  logic                        decide_en;
  logic                        decide_clk;
  logic         [NumSlots-1:0] report;
  logic         [NumSlots-1:0] evict;
  entry_t       [NumSlots-1:0] write_entry;

  // Filter state
  key_t                        filter_key_q       [FilterEntries];
  key_t                        filter_key_d       [FilterEntries];
  entry_mask_t                 filter_write;
  entry_mask_t                 filter_valid_q;
  entry_mask_t                 filter_valid_d;
  entry_t                      write_ptr_q;
  entry_t                      write_ptr_d;
  logic                        full_q;
  logic                        full_d;
  entry_mask_t                 written_q;
  logic         [NumSlots-1:0] inserted_q;

  // Report FIFO and stream
  logic                        stream_wait;
  logic         [         1:0] report_push;
  report_t                     report_data        [            2];
  report_t                     report_head;
  // One word leaves per cycle, so the second valid is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [         1:0] report_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        report_pop;
  fifo_count_t                 report_count;
  fifo_count_t                 report_free;

  // Credits and events
  event_count_t                report_total;
  event_count_t                evict_total;
  event_count_t                quiet_total;
  credit_t                     credit_sum;
  credit_t                     credit_out_d;
  credit_t                     credit_pending_q;
  credit_t                     credit_pending_d;
  event_count_t                credit_return_q;
  event_count_t                report_event_q;
  event_count_t                evict_event_q;

  // Pop one key per valid update, in slot order
  always_comb begin
    int unsigned position;
    position  = 0;
    in_lookup = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      in_lookup.key[slot]      = key_head_i[position];
      in_lookup.estimate[slot] = result_i.estimate[slot];
      if (result_i.valid[slot]) begin
        position++;
      end
    end
    key_pop_o = '0;
    for (int unsigned pop = 0; pop < 2; pop++) begin
      key_pop_o[pop] = position > pop;
    end
  end

  // Compare estimates with the threshold of their epoch
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_candidate
    assign in_candidate[slot] = result_i.valid[slot] && threshold_q != '0
                                && result_i.estimate[slot] >= threshold_q;
  end

  // Load the threshold where the marker enters, or at an immediate load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= '0;
    end else if (result_i.marker || cfg_load_i) begin
      threshold_q <= epoch_cfg_i.threshold;
    end
  end

  // Lookup stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q     <= '0;
      lookup_candidate_q <= '0;
      lookup_marker_q    <= 1'b0;
    end else begin
      lookup_valid_q     <= result_i.valid;
      lookup_candidate_q <= in_candidate;
      lookup_marker_q    <= result_i.marker;
    end
  end

  assign lookup_en = |in_candidate;

  tcms_clock_gate u_lookup_gate (
      .clk_i    (clk_i),
      .en_i     (lookup_en),
      .test_en_i(test_en_i),
      .clk_o    (lookup_clk)
  );

  tcms_pipe_reg #(
      .T(lookup_t)
  ) u_lookup_reg (
      .clk_i(lookup_clk),
      .en_i (lookup_en),
      .d_i  (in_lookup),
      .q_o  (lookup_q)
  );

  // Compare each candidate with every entry and with the older slot. The
  // keys in the decide stage are compared too, because their inserts reach
  // the entries only at the end of this cycle.
  always_comb begin
    lookup_result          = '0;
    lookup_result.key      = lookup_q.key;
    lookup_result.estimate = lookup_q.estimate;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      for (int unsigned entry = 0; entry < FilterEntries; entry++) begin
        lookup_result.match[slot][entry] = lookup_q.key[slot] == filter_key_q[entry];
      end
      for (int unsigned other = 0; other < NumSlots; other++) begin
        lookup_result.recent[slot][other] = lookup_q.key[slot] == decide_q.key[other];
        if (other < slot) begin
          lookup_result.same[slot][other] = lookup_q.key[slot] == lookup_q.key[other];
        end
      end
    end
  end

  // Decide stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_valid_q     <= '0;
      decide_candidate_q <= '0;
      decide_marker_q    <= 1'b0;
    end else begin
      decide_valid_q     <= lookup_valid_q;
      decide_candidate_q <= lookup_candidate_q;
      decide_marker_q    <= lookup_marker_q;
    end
  end

  assign decide_en = |lookup_candidate_q;

  tcms_clock_gate u_decide_gate (
      .clk_i    (clk_i),
      .en_i     (decide_en),
      .test_en_i(test_en_i),
      .clk_o    (decide_clk)
  );

  tcms_pipe_reg #(
      .T(decide_t)
  ) u_decide_reg (
      .clk_i(decide_clk),
      .en_i (decide_en),
      .d_i  (lookup_result),
      .q_o  (decide_q)
  );

  // Decide the slots in order. An entry written in the previous cycle was
  // compared before its write, so its match is dropped and the bypass of
  // the previous inserts stands in for it.
  always_comb begin
    entry_mask_t live;
    entry_mask_t written_now;
    entry_t      position;
    logic        full;
    logic        hit;
    report      = '0;
    evict       = '0;
    write_entry = '0;
    written_now = '0;
    position    = write_ptr_q;
    full        = full_q;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      live = decide_q.match[slot] & filter_valid_q & ~written_q & ~written_now;
      hit  = (|live) || (|(decide_q.recent[slot] & inserted_q));
      for (int unsigned other = 0; other < slot; other++) begin
        hit = hit || (decide_q.same[slot][other] && report[other]);
      end
      write_entry[slot] = position;
      if (decide_candidate_q[slot] && !hit) begin
        report[slot] = 1'b1;
        evict[slot]  = full;
        written_now  = written_now | (entry_mask_t'(1) << position);
        if (position == entry_t'(FilterEntries - 1)) begin
          full = 1'b1;
        end
        position = next_entry(position);
      end
    end
    write_ptr_d  = position;
    full_d       = full;
    filter_write = written_now;
  end

  // Enter the reported keys
  always_comb begin
    for (int unsigned entry = 0; entry < FilterEntries; entry++) begin
      filter_key_d[entry] = decide_q.key[0];
      for (int unsigned slot = 1; slot < NumSlots; slot++) begin
        if (report[slot] && write_entry[slot] == entry_t'(entry)) begin
          filter_key_d[entry] = decide_q.key[slot];
        end
      end
    end
  end

  for (genvar entry = 0; entry < FilterEntries; entry++) begin : g_entry
    logic key_clk;

    tcms_clock_gate u_key_gate (
        .clk_i    (clk_i),
        .en_i     (filter_write[entry]),
        .test_en_i(test_en_i),
        .clk_o    (key_clk)
    );

    tcms_pipe_reg #(
        .T(key_t)
    ) u_key_reg (
        .clk_i(key_clk),
        .en_i (filter_write[entry]),
        .d_i  (filter_key_d[entry]),
        .q_o  (filter_key_q[entry])
    );
  end

  // Empty the filter where the marker passes
  assign filter_valid_d = decide_marker_q ? '0 : (filter_valid_q | filter_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_valid_q <= '0;
      write_ptr_q    <= '0;
      full_q         <= 1'b0;
      written_q      <= '0;
      inserted_q     <= '0;
      epoch_q        <= '0;
    end else begin
      filter_valid_q <= filter_valid_d;
      written_q      <= filter_write;
      inserted_q     <= report;
      if (decide_marker_q) begin
        write_ptr_q <= '0;
        full_q      <= 1'b0;
        epoch_q     <= epoch_q + epoch_t'(1);
      end else begin
        write_ptr_q <= write_ptr_d;
        full_q      <= full_d;
      end
    end
  end

  assign marker_seen_o = decide_marker_q;

  // Pack the reports, oldest first
  always_comb begin
    report_t slot_report[NumSlots];
    int unsigned port;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      slot_report[slot]                   = '0;
      slot_report[slot].epoch             = epoch_q;
      slot_report[slot].estimate          = ImageCounterWidth'(decide_q.estimate[slot]);
      slot_report[slot].key[KeyWidth-1:0] = decide_q.key[slot];
    end
    report_push    = '0;
    report_data[0] = slot_report[0];
    report_data[1] = slot_report[NumSlots-1];
    port           = 0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      if (report[slot]) begin
        report_push[port] = 1'b1;
        report_data[port] = slot_report[slot];
        port++;
      end
    end
  end

  // Report FIFO, drained by the stream one word per cycle. Past 4,096 bits it
  // is kept in register-file tiles.
  tcms_fifo_ram #(
      .T       (report_t),
      .Depth   (ReportFifoDepth),
      .UseTiles(ReportTiles)
  ) u_report_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .push_i      (report_push),
      .push_data_i (report_data),
      .pop_i       (report_pop),
      .head_data_o (report_head),
      .head_valid_o(report_head_valid),
      .count_o     (report_count),
      .free_o      (report_free)
  );

  assign m_axis_tvalid_o = report_head_valid[0];
  assign m_axis_tdata_o  = report_head;
  assign report_pop      = m_axis_tvalid_o && m_axis_tready_i;
  assign stream_wait     = m_axis_tvalid_o && !m_axis_tready_i;

  // Count reports, evictions and updates that will not report
  always_comb begin
    report_total = '0;
    evict_total  = '0;
    quiet_total  = '0;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      report_total += event_count_t'(report[slot]);
      evict_total += event_count_t'(evict[slot]);
      quiet_total += event_count_t'(decide_valid_q[slot] && !report[slot]);
    end
  end

  // Return at most NumSlots credits a cycle and hold the rest. A cycle can
  // free every slot and pop a report as well.
  assign credit_sum = credit_pending_q + credit_t'(quiet_total) + credit_t'(report_pop);
  assign credit_out_d = (credit_sum > credit_t'(NumSlots)) ? credit_t'(NumSlots) : credit_sum;
  assign credit_pending_d = credit_sum - credit_out_d;

  // Register the credits and events to keep them off the decide path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_pending_q <= '0;
      credit_return_q  <= '0;
      report_event_q   <= '0;
      evict_event_q    <= '0;
    end else begin
      credit_pending_q <= credit_pending_d;
      credit_return_q  <= event_count_t'(credit_out_d);
      report_event_q   <= report_total;
      evict_event_q    <= evict_total;
    end
  end

  assign credit_return_o = credit_return_q;
  assign report_event_o = report_event_q;
  assign evict_event_o = evict_event_q;

  assign busy_o = (|lookup_valid_q) || lookup_marker_q || (|decide_valid_q) || decide_marker_q
                  || report_count != '0 || credit_pending_q != '0 || credit_return_q != '0;

  // Configuration checks
  `TCMS_ASSERT_INIT(SlotCount_A, NumSlots >= 1 && NumSlots <= 2)
  `TCMS_ASSERT_INIT(FilterSize_A, FilterEntries >= 2 * NumSlots)
  `TCMS_ASSERT_INIT(ReportKey_A, KeyWidth <= ReportKeyWidth)

  // Input checks
  `TCMS_ASSERT_KNOWN(ResultKnown_A, {result_i.marker, result_i.valid})
  `TCMS_ASSERT_KNOWN(LoadKnown_A, cfg_load_i)
  `TCMS_ASSERT(MarkerAlone_A, result_i.marker |-> result_i.valid == '0)
  `TCMS_ASSERT(KeyPopValid_A, (key_pop_o & ~key_valid_i) == '0)
  `TCMS_ASSERT(EpochTrack_A, epoch_i == epoch_q || epoch_i == epoch_q + epoch_t'(1))

  // Filter occupancy
  `TCMS_ASSERT(FilterShape_A, filter_valid_q == occupied(write_ptr_q, full_q))
  `TCMS_ASSERT(FilterWrittenValid_A, (written_q & ~filter_valid_q) == '0)
  `TCMS_ASSERT(EvictOnlyFull_A, evict_total != '0 |-> full_q || report_total > event_count_t'(1))

  // Report FIFO and credits
  `TCMS_ASSERT(ReportRoom_A, fifo_count_t'(report_total) <= report_free)
  `TCMS_ASSERT(CreditCap_A, credit_return_o <= event_count_t'(NumSlots))
  `TCMS_ASSERT(CreditPending_A, credit_pending_q <= credit_t'(ReportFifoDepth))

  // Report stream
  `TCMS_ASSERT(StreamHold_A, stream_wait |=> m_axis_tvalid_o && $stable(m_axis_tdata_o))
  `TCMS_ASSERT_KNOWN(StreamValidKnown_A, m_axis_tvalid_o)

  // Corner cases worth seeing
  `TCMS_COVER(EvictCover_C, evict_total != '0)
  `TCMS_COVER(BypassCover_C, decide_candidate_q != '0 && (|(decide_q.recent[0] & inserted_q)))
  `TCMS_COVER(CreditHeldCover_C, credit_pending_q != '0)

endmodule

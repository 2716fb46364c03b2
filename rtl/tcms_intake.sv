// Update intake

`include "tcms_assert.svh"

module tcms_intake
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::WindowDepth;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         test_en_i,
    // Update streams
    input  logic         [                 NumLanes-1:0] s_axis_tvalid_i,
    output logic         [                 NumLanes-1:0] s_axis_tready_o,
    input  key_t         [                 NumLanes-1:0] s_axis_tdata_i,
    input  weight_t      [                 NumLanes-1:0] s_axis_tuser_i,
    // Control and staged configuration
    input  logic                                         enable_i,
    input  logic                                         clearing_i,
    // Only the key mask and mode of the staged set are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  epoch_cfg_t                                   epoch_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Swap marker
    input  logic                                         marker_req_i,
    output logic                                         marker_take_o,
    // Issue queue room and beats to the hash
    input  logic         [$clog2(IssueQueueDepth+1)-1:0] iq_free_i,
    output intake_beat_t                                 beat_o,
    // Key FIFO to the reporter
    output key_t                                         key_head_o     [2],
    output logic         [                          1:0] key_valid_o,
    input  logic         [                          1:0] key_pop_i,
    // Status
    output logic         [                  SlotWidth:0] accepted_o,
    output logic                                         stall_o,
    output logic                                         busy_o
);

  localparam int unsigned IqCountWidth = $clog2(IssueQueueDepth + 1);
  localparam int unsigned KeyCountWidth = $clog2(KeyFifoDepth) + 1;
  localparam int unsigned EntryWidth = $clog2(NumLanes + 1);
  localparam int unsigned InflightStages = 1 + HashLatency;
  // Stages R1 to C, where an issued update holds its key
  localparam int unsigned IssuedStages = 5;
  localparam int unsigned KeyBound = IssueQueueDepth + WindowDepth + NumSlots * IssuedStages;

  typedef logic [IqCountWidth-1:0] iq_count_t;
  typedef logic [KeyCountWidth-1:0] key_count_t;
  typedef logic [EntryWidth-1:0] entries_t;

  logic                        ready;
  logic                        iq_room;
  logic                        iq_room_marker;
  logic                        key_room;
  logic         [NumLanes-1:0] accept;
  intake_beat_t                in_beat;
  logic                        in_valid;
  logic                        skid_in_ready;
  logic                        skid_out_valid;
  intake_beat_t                skid_out_beat;
  entries_t                    in_entries;
  entries_t                    stage_entries_q[InflightStages];
  iq_count_t                   inflight_d;
  iq_count_t                   inflight_q;
  iq_count_t                   inflight_sum;
  logic         [         1:0] key_push;
  key_t                        key_push_data  [             2];
  key_count_t                  key_count;
  key_count_t                  key_free;

  // Reserve issue queue entries for the skid buffer, the hash stages and this
  // cycle, because nothing below the intake can stall
  assign iq_room         = iq_free_i >= inflight_q + iq_count_t'(NumLanes);
  assign iq_room_marker  = iq_free_i > inflight_q;
  assign key_room        = key_free >= key_count_t'(NumLanes);

  // Take a requested marker ahead of updates
  assign marker_take_o   = marker_req_i && !clearing_i && iq_room_marker;

  // Share one ready across the lanes
  assign ready           = enable_i && !clearing_i && !marker_take_o && iq_room && key_room;
  assign s_axis_tready_o = {NumLanes{ready}};
  assign accept          = s_axis_tvalid_i & {NumLanes{ready}};

  // Mask, weigh and pack the accepted lanes from lane 0 up
  always_comb begin
    int unsigned slot;
    in_beat        = '0;
    in_beat.marker = marker_take_o;
    slot           = 0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (accept[lane]) begin
        in_beat.valid[slot]  = 1'b1;
        in_beat.key[slot]    = s_axis_tdata_i[lane] & epoch_cfg_i.key_mask;
        in_beat.weight[slot] = epoch_cfg_i.byte_mode ? s_axis_tuser_i[lane] : weight_t'(1);
        slot++;
      end
    end
  end

  assign in_valid = marker_take_o || (|accept);

  // Keep each cycle's pair or marker in one record. Queue room is reserved
  // at acceptance, so the output never waits and the skid entry stays empty.
  tcms_skid #(
      .T(intake_beat_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .in_valid_i (in_valid),
      .in_ready_o (skid_in_ready),
      .in_data_i  (in_beat),
      .out_valid_o(skid_out_valid),
      .out_ready_i(1'b1),
      .out_data_o (skid_out_beat)
  );

  always_comb begin
    beat_o        = skid_out_beat;
    beat_o.marker = skid_out_valid && skid_out_beat.marker;
    beat_o.valid  = skid_out_valid ? skid_out_beat.valid : '0;
  end

  // Count queue entries between acceptance and the issue queue
  always_comb begin
    in_entries = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      in_entries += entries_t'(accept[lane]);
    end
    if (marker_take_o) begin
      in_entries = entries_t'(1);
    end
  end

  // Keep the sum in a register to keep the adders out of the ready path
  assign inflight_d = inflight_q + iq_count_t'(in_entries)
                      - iq_count_t'(stage_entries_q[InflightStages-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < InflightStages; stage++) begin
        stage_entries_q[stage] <= '0;
      end
      inflight_q <= '0;
    end else begin
      stage_entries_q[0] <= in_entries;
      for (int unsigned stage = 1; stage < InflightStages; stage++) begin
        stage_entries_q[stage] <= stage_entries_q[stage-1];
      end
      inflight_q <= inflight_d;
    end
  end

  always_comb begin
    inflight_sum = '0;
    for (int unsigned stage = 0; stage < InflightStages; stage++) begin
      inflight_sum += iq_count_t'(stage_entries_q[stage]);
    end
  end

  // Push the masked keys in acceptance order
  always_comb begin
    key_push         = '0;
    key_push_data[0] = in_beat.key[0];
    key_push_data[1] = '0;
    key_push[0]      = in_beat.valid[0];
    if (NumLanes > 1) begin
      key_push[1]      = in_beat.valid[NumLanes-1];
      key_push_data[1] = in_beat.key[NumLanes-1];
    end
  end

  tcms_fifo #(
      .T    (key_t),
      .Depth(KeyFifoDepth)
  ) u_key_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .push_i      (key_push),
      .push_data_i (key_push_data),
      .pop_i       (key_pop_i),
      .head_data_o (key_head_o),
      .head_valid_o(key_valid_o),
      .count_o     (key_count),
      .free_o      (key_free)
  );

  // Report acceptance, stalls and occupancy
  always_comb begin
    accepted_o = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      accepted_o += (SlotWidth + 1)'(accept[lane]);
    end
  end

  assign stall_o = |(s_axis_tvalid_i & ~s_axis_tready_o);
  assign busy_o  = inflight_q != '0 || key_count != '0;

  // Stream and queue checks
  // Written on the ports themselves, because Verilator samples a helper net here one step late
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_check
    `TCMS_ASSERT(
        StreamHold_A,
        s_axis_tvalid_i[lane] && !s_axis_tready_o[lane] |=>
            s_axis_tvalid_i[lane] && $stable({s_axis_tdata_i[lane], s_axis_tuser_i[lane]}))
  end

  `TCMS_ASSERT_INIT(LaneCount_A, NumLanes >= 1 && NumLanes <= 2)
  `TCMS_ASSERT_KNOWN(ValidKnown_A, s_axis_tvalid_i)
  `TCMS_ASSERT_KNOWN(ReadyKnown_A, s_axis_tready_o)
  `TCMS_ASSERT(AcceptEnabled_A, |accept |-> enable_i && !clearing_i)
  `TCMS_ASSERT(MarkerAlone_A, marker_take_o |-> accept == '0)
  `TCMS_ASSERT(BeatMarkerAlone_A, beat_o.marker |-> beat_o.valid == '0)
  `TCMS_ASSERT(SkidNeverFull_A, skid_in_ready)
  `TCMS_ASSERT(IqReserved_A, inflight_q <= iq_free_i)
  `TCMS_ASSERT(InflightSum_A, inflight_q == inflight_sum)
  `TCMS_ASSERT(KeyRoom_A, key_count_t'(accepted_o) <= key_free)

  // Key FIFO depth. A key is held from acceptance to its result at C, and
  // the queue reservation, the window and the fixed stages R1 to C bound the
  // keys held. Room in the issue queue then always implies room for keys.
  `TCMS_ASSERT_INIT(KeyFifoDepth_A, KeyFifoDepth >= KeyBound)
  `TCMS_ASSERT(KeyBound_A, key_count <= key_count_t'(KeyBound))
  `TCMS_ASSERT(KeyNeverLimits_A, iq_room |-> key_room)

endmodule

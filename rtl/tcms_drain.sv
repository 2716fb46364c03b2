// Shadow copy drain

`include "tcms_assert.svh"

module tcms_drain
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    localparam int unsigned AxiLenWidth   = 8,
    localparam int unsigned AxiSizeWidth  = 3,
    localparam int unsigned AxiBurstWidth = 2,
    localparam int unsigned AxiCacheWidth = 4,
    localparam int unsigned AxiProtWidth  = 3,
    localparam int unsigned AxiRespWidth  = 2,
    localparam int unsigned AxiStrbWidth  = AxiDataWidth / 8
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               test_en_i,
    input  logic                                               drain_start_i,
    input  logic      [   AxiAddrWidth-1:0]                    base_i,
    output drain_rd_t                                          drain_rd_o,
    input  counter_t  [CountersPerBeat-1:0][              1:0] drain_rdata_i,
    output drain_wr_t                                          drain_wr_o,
    input  logic      [        NumRows-1:0][RegionsPerRow-1:0] touched_i,
    output logic                                               touch_clr_o,
    output row_t                                               touch_clr_row_o,
    output region_t                                            touch_clr_region_o,
    output logic      [     AxiIdWidth-1:0]                    m_axi_awid_o,
    output logic      [   AxiAddrWidth-1:0]                    m_axi_awaddr_o,
    output logic      [    AxiLenWidth-1:0]                    m_axi_awlen_o,
    output logic      [   AxiSizeWidth-1:0]                    m_axi_awsize_o,
    output logic      [  AxiBurstWidth-1:0]                    m_axi_awburst_o,
    output logic      [  AxiCacheWidth-1:0]                    m_axi_awcache_o,
    output logic      [   AxiProtWidth-1:0]                    m_axi_awprot_o,
    output logic                                               m_axi_awvalid_o,
    input  logic                                               m_axi_awready_i,
    output logic      [   AxiDataWidth-1:0]                    m_axi_wdata_o,
    output logic      [   AxiStrbWidth-1:0]                    m_axi_wstrb_o,
    output logic                                               m_axi_wlast_o,
    output logic                                               m_axi_wvalid_o,
    input  logic                                               m_axi_wready_i,
    input  logic      [     AxiIdWidth-1:0]                    m_axi_bid_i,
    input  logic      [   AxiRespWidth-1:0]                    m_axi_bresp_i,
    input  logic                                               m_axi_bvalid_i,
    output logic                                               m_axi_bready_o,
    output logic                                               drain_done_o,
    output logic                                               busy_o,
    output logic                                               err_event_o,
    output logic      [   AxiAddrWidth-1:0]                    err_addr_o,
    output logic                                               image_bad_o
);

  // Image geometry
  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned TotalBursts = NumRows * RegionsPerRow;
  localparam int unsigned BurstCountWidth = $clog2(TotalBursts + 1);
  localparam int unsigned BurstIndexWidth = (TotalBursts > 1) ? $clog2(TotalBursts) : 1;
  localparam int unsigned BurstBits = $clog2(BurstBeats);
  localparam int unsigned GroupBits = $clog2(BankGroups);
  localparam int unsigned RegionBits = $clog2(RegionsPerRow);
  localparam int unsigned OutstandingWidth = $clog2(DrainOutstanding + 1);
  localparam int unsigned WriteFifoDepth = 4;
  localparam int unsigned WriteFifoCountWidth = $clog2(WriteFifoDepth) + 1;

  // Fixed burst attributes
  localparam logic [AxiLenWidth-1:0] BurstLen = AxiLenWidth'(BurstBeats - 1);
  localparam logic [AxiSizeWidth-1:0] BurstSize = AxiSizeWidth'($clog2(BeatBytes));
  localparam logic [AxiBurstWidth-1:0] BurstIncr = 2'b01;
  localparam logic [AxiCacheWidth-1:0] CacheNormal = 4'b0010;
  localparam logic [AxiRespWidth-1:0] RespOkay = 2'b00;

  typedef logic [BurstCountWidth-1:0] burst_count_t;
  typedef logic [BurstIndexWidth-1:0] burst_index_t;
  typedef logic [BurstBits-1:0] beat_count_t;
  typedef logic [OutstandingWidth-1:0] outstanding_t;
  typedef logic signed [OutstandingWidth:0] write_open_t;
  typedef logic [WriteFifoCountWidth-1:0] fifo_count_t;
  typedef logic [CountersPerBeat-1:0][1:0] half_mask_t;
  typedef counter_t [CountersPerBeat-1:0] beat_data_t;

  typedef enum logic [1:0] {
    BeatZero = 2'd0,
    BeatRead = 2'd1,
    BeatHeld = 2'd2
  } beat_kind_e;

  // One sequenced beat on its way to the write FIFO
  typedef struct packed {
    beat_kind_e kind;
    logic       last;
    row_t       row;
    group_t     group;
    pair_t      pair;
  } step_t;

  // Zero write-back of one read
  typedef struct packed {
    row_t       row;
    group_t     group;
    pair_t      pair;
    half_mask_t mask;
  } clear_t;

  typedef struct packed {
    logic       last;
    beat_data_t data;
  } write_beat_t;

  logic         [ TotalBursts-1:0] touched_flat;

  // Sequencer state
  logic                            seq_active_q;
  burst_count_t                    seq_burst_q;
  burst_count_t                    seq_next_q;
  beat_count_t                     seq_beat_q;
  logic                            seq_touched_q;
  logic                            seq_next_touched;
  logic                            seq_fire;
  logic                            seq_last;
  logic                            seq_half;
  row_t                            seq_row;
  region_t                         seq_region;
  int unsigned                     seq_beat_in_row;
  step_t                           seq_step;

  // Read data stage
  logic                            read_valid_q;
  step_t                           read_step_q;
  beat_data_t                      read_first;
  beat_data_t                      read_second;
  beat_data_t                      hold_q           [BankGroups];
  logic         [  BankGroups-1:0] hold_en;
  half_mask_t                      read_mask;
  write_beat_t                     push_beat;

  // Zero write-back stage
  logic                            clear_valid_d;
  logic                            clear_valid_q;
  clear_t                          clear_d;
  clear_t                          clear_q;

  // Write data FIFO
  logic         [             1:0] fifo_push;
  write_beat_t                     fifo_push_data   [         2];
  logic         [             1:0] fifo_pop;
  write_beat_t                     fifo_head        [         2];
  logic         [             1:0] fifo_head_valid;
  fifo_count_t                     fifo_count;
  fifo_count_t                     fifo_free;

  // Bus state
  logic                            busy_q;
  logic                            awvalid_q;
  logic         [AxiAddrWidth-1:0] aw_addr_q;
  burst_count_t                    aw_count_q;
  burst_count_t                    aw_count_d;
  outstanding_t                    outstanding_q;
  outstanding_t                    outstanding_d;
  write_open_t                     write_open_q;
  write_open_t                     write_open_d;
  logic                            write_allowed;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            b_fire;
  logic                            b_error;
  burst_count_t                    b_count_q;
  logic         [AxiAddrWidth-1:0] b_addr_q;
  logic                            b_last;
  logic                            image_bad_q;

  assign touched_flat = touched_i;

  // Sequence the beats of the image in address order
  assign seq_fire = seq_active_q && (fifo_free > fifo_count_t'(read_valid_q));
  assign seq_last = seq_beat_q == beat_count_t'(BurstBeats - 1);
  assign seq_half = seq_beat_q[GroupBits];
  assign seq_row = row_t'(seq_burst_q >> RegionBits);
  assign seq_region = region_t'(32'(seq_burst_q) & (RegionsPerRow - 1));
  assign seq_beat_in_row = (32'(seq_region) << BurstBits) | 32'(seq_beat_q);

  always_comb begin
    seq_step.last  = seq_last;
    seq_step.row   = seq_row;
    seq_step.group = group_t'(32'(seq_beat_q) & (BankGroups - 1));
    seq_step.pair  = pair_t'(seq_beat_in_row >> (GroupBits + 1));
    if (!seq_touched_q) begin
      seq_step.kind = BeatZero;
    end else if (!seq_half) begin
      seq_step.kind = BeatRead;
    end else begin
      seq_step.kind = BeatHeld;
    end
  end

  // Look up the next region while the current one is sent
  assign seq_next_touched = (seq_next_q < burst_count_t'(TotalBursts))
                          && touched_flat[burst_index_t'(seq_next_q)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q  <= 1'b0;
      seq_burst_q   <= '0;
      seq_next_q    <= '0;
      seq_beat_q    <= '0;
      seq_touched_q <= 1'b0;
    end else if (drain_start_i) begin
      seq_active_q  <= 1'b1;
      seq_burst_q   <= '0;
      seq_next_q    <= burst_count_t'(1);
      seq_beat_q    <= '0;
      seq_touched_q <= touched_flat[0];
    end else if (seq_fire) begin
      seq_beat_q <= seq_beat_q + 1'b1;
      if (seq_last) begin
        seq_burst_q   <= seq_next_q;
        seq_next_q    <= seq_next_q + 1'b1;
        seq_touched_q <= seq_next_touched;
        if (seq_next_q == burst_count_t'(TotalBursts)) begin
          seq_active_q <= 1'b0;
        end
      end
    end
  end

  // Read the first half of a touched pair word, and clear the region behind it
  always_comb begin
    drain_rd_o       = '0;
    drain_rd_o.valid = seq_fire && (seq_step.kind == BeatRead);
    drain_rd_o.row   = seq_step.row;
    drain_rd_o.group = seq_step.group;
    drain_rd_o.pair  = seq_step.pair;
  end

  assign touch_clr_o        = seq_fire && seq_last && seq_touched_q;
  assign touch_clr_row_o    = seq_row;
  assign touch_clr_region_o = seq_region;

  // Read data stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= seq_fire;
    end
  end

  tcms_pipe_reg #(
      .T(step_t)
  ) u_read_step (
      .clk_i(clk_i),
      .en_i (seq_fire),
      .d_i  (seq_step),
      .q_o  (read_step_q)
  );

  // Split the pair word into its two beats
  always_comb begin
    for (int c = 0; c < CountersPerBeat; c++) begin
      read_first[c]  = drain_rdata_i[c][0];
      read_second[c] = drain_rdata_i[c][1];
      for (int h = 0; h < 2; h++) begin
        read_mask[c][h] = drain_rdata_i[c][h] != '0;
      end
    end
  end

  // Keep the second beats until their turn
  for (genvar g = 0; g < BankGroups; g++) begin : g_hold
    logic hold_clk;

    assign hold_en[g] = read_valid_q && (read_step_q.kind == BeatRead)
                      && (read_step_q.group == group_t'(g));

    tcms_clock_gate u_hold_gate (
        .clk_i    (clk_i),
        .en_i     (hold_en[g]),
        .test_en_i(test_en_i),
        .clk_o    (hold_clk)
    );

    tcms_pipe_reg #(
        .T(beat_data_t)
    ) u_hold (
        .clk_i(hold_clk),
        .en_i (hold_en[g]),
        .d_i  (read_second),
        .q_o  (hold_q[g])
    );
  end

  // Pick the beat data
  always_comb begin
    push_beat.last = read_step_q.last;
    unique case (read_step_q.kind)
      BeatRead: push_beat.data = read_first;
      BeatHeld: push_beat.data = hold_q[read_step_q.group];
      default:  push_beat.data = '0;
    endcase
  end

  assign fifo_push         = {1'b0, read_valid_q};
  assign fifo_push_data[0] = push_beat;
  assign fifo_push_data[1] = push_beat;

  // Write zero back to the nonzero halves
  assign clear_valid_d     = read_valid_q && (read_step_q.kind == BeatRead) && (|read_mask);

  always_comb begin
    clear_d.row   = read_step_q.row;
    clear_d.group = read_step_q.group;
    clear_d.pair  = read_step_q.pair;
    clear_d.mask  = read_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= clear_valid_d;
    end
  end

  tcms_pipe_reg #(
      .T(clear_t)
  ) u_clear (
      .clk_i(clk_i),
      .en_i (clear_valid_d),
      .d_i  (clear_d),
      .q_o  (clear_q)
  );

  always_comb begin
    drain_wr_o       = '0;
    drain_wr_o.valid = clear_valid_q;
    drain_wr_o.row   = clear_q.row;
    drain_wr_o.group = clear_q.group;
    drain_wr_o.pair  = clear_q.pair;
    drain_wr_o.mask  = clear_valid_q ? clear_q.mask : '0;
  end

  // Write data FIFO
  tcms_fifo #(
      .T    (write_beat_t),
      .Depth(WriteFifoDepth)
  ) u_write_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .push_i      (fifo_push),
      .push_data_i (fifo_push_data),
      .pop_i       (fifo_pop),
      .head_data_o (fifo_head),
      .head_valid_o(fifo_head_valid),
      .count_o     (fifo_count),
      .free_o      (fifo_free)
  );

  // Handshakes
  assign aw_fire = awvalid_q && m_axi_awready_i;
  assign w_fire = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire = m_axi_bvalid_i && m_axi_bready_o;
  assign b_error = b_fire && (m_axi_bresp_i != RespOkay);
  assign b_last  = b_fire && (b_count_q == burst_count_t'(TotalBursts - 1));
  assign fifo_pop = {1'b0, w_fire};

  // Count bursts from the address handshake to the response, and bursts whose address is taken
  // but whose data is not complete. The count is -1 while the data of the burst on offer is
  // complete ahead of its address.
  assign write_open_d = write_open_q + write_open_t'(aw_fire)
                      - write_open_t'(w_fire && m_axi_wlast_o);
  assign outstanding_d = outstanding_q + outstanding_t'(aw_fire) - outstanding_t'(b_fire);
  assign aw_count_d = aw_count_q + burst_count_t'(aw_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      awvalid_q     <= 1'b0;
      aw_addr_q     <= '0;
      aw_count_q    <= '0;
      outstanding_q <= '0;
      write_open_q  <= '0;
      b_count_q     <= '0;
      b_addr_q      <= '0;
      image_bad_q   <= 1'b0;
    end else begin
      outstanding_q <= outstanding_d;
      write_open_q  <= write_open_d;

      // Capture the base at the start
      if (drain_start_i) begin
        busy_q      <= 1'b1;
        awvalid_q   <= 1'b1;
        aw_addr_q   <= base_i;
        aw_count_q  <= '0;
        b_count_q   <= '0;
        b_addr_q    <= base_i;
        image_bad_q <= 1'b0;
      end else begin
        // Issue addresses up to the outstanding limit
        aw_count_q <= aw_count_d;
        if (aw_fire) begin
          aw_addr_q <= aw_addr_q + AxiAddrWidth'(BurstBytes);
        end
        awvalid_q <= busy_q && (aw_count_d < burst_count_t'(TotalBursts))
                   && (outstanding_d < outstanding_t'(DrainOutstanding));

        // Collect the responses
        if (b_fire) begin
          b_count_q <= b_count_q + 1'b1;
          b_addr_q  <= b_addr_q + AxiAddrWidth'(BurstBytes);
        end
        if (b_last) begin
          busy_q <= 1'b0;
        end
        if (b_error) begin
          image_bad_q <= 1'b1;
        end
      end
    end
  end

  // Address channel
  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = BurstLen;
  assign m_axi_awsize_o  = BurstSize;
  assign m_axi_awburst_o = BurstIncr;
  assign m_axi_awcache_o = CacheNormal;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awvalid_o = awvalid_q;

  // Widen each counter to its image field
  always_comb begin
    m_axi_wdata_o = '0;
    for (int c = 0; c < CountersPerBeat; c++) begin
      m_axi_wdata_o[c*ImageCounterWidth+:ImageCounterWidth] = ImageCounterWidth'(
          fifo_head[0].data[c]
      );
    end
  end

  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = fifo_head_valid[0] && fifo_head[0].last;

  // Send a burst's data once its address is on offer. A slave may wait for WVALID before it
  // raises AWREADY, so the data must not wait for the address handshake.
  assign write_allowed  = !write_open_q[OutstandingWidth] && (write_open_q != '0 || awvalid_q);
  assign m_axi_wvalid_o = fifo_head_valid[0] && write_allowed;

  // Response channel
  assign m_axi_bready_o = busy_q;

  // Report the end and every error in the cycle of the response, so the epoch manager and the
  // registers see them as the specification times them
  assign drain_done_o   = b_last;
  assign busy_o         = busy_q;
  assign err_event_o    = b_error;
  assign err_addr_o     = b_addr_q;
  assign image_bad_o    = image_bad_q || b_error;

  // Leave the response ID and the second FIFO port unused, because every burst has ID 0
  logic unused_ports;
  assign unused_ports = ^{m_axi_bid_i, fifo_head_valid[1], fifo_head[1]};

  // Protocol checks
`ifdef TCMS_SVA_ON
  beat_count_t w_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (w_fire) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  `TCMS_ASSERT_KNOWN(AwReadyKnown_A, m_axi_awready_i)
  `TCMS_ASSERT_KNOWN(WReadyKnown_A, m_axi_wready_i)
  `TCMS_ASSERT_KNOWN(BValidKnown_A, m_axi_bvalid_i)
  `TCMS_ASSERT(AwHold_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                         (m_axi_awaddr_o))
  `TCMS_ASSERT(WHold_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                        (m_axi_wdata_o) && $stable(m_axi_wlast_o))
  `TCMS_ASSERT(WDataKnown_A, m_axi_wvalid_o |-> !$isunknown({m_axi_wdata_o, m_axi_wlast_o}))
  `TCMS_ASSERT(WLastOnLastBeat_A,
               m_axi_wvalid_o |-> m_axi_wlast_o == (w_beat_q == beat_count_t'(BurstBeats - 1)))
  `TCMS_ASSERT(AwAligned_A,
               m_axi_awvalid_o |-> (m_axi_awaddr_o & AxiAddrWidth'(BurstBytes - 1)) == '0)
  `TCMS_ASSERT(OutstandingBound_A, outstanding_q <= outstanding_t'(DrainOutstanding))
  `TCMS_ASSERT(WriteOpenBound_A,
               write_open_q <= write_open_t'(outstanding_q) && write_open_q >= -write_open_t'(1))
  `TCMS_ASSERT(DataAheadOnOffer_A, write_open_q < write_open_t'(0) |-> m_axi_awvalid_o)
  `TCMS_ASSERT(AwCountBound_A, aw_count_q <= burst_count_t'(TotalBursts))
  `TCMS_ASSUME(ResponseExpected_M, m_axi_bvalid_i |-> outstanding_q != '0)
  `TCMS_ASSERT(StartWhenIdle_A, drain_start_i |-> !busy_q && !seq_active_q && outstanding_q == '0)
  `TCMS_ASSERT(ReadOnlyWhenTouched_A, drain_rd_o.valid |-> seq_touched_q)
  `TCMS_ASSERT(
      NoReadOfClearedPair_A,
      drain_rd_o.valid && drain_wr_o.valid |-> drain_rd_o.row != drain_wr_o.row || drain_rd_o.group != drain_wr_o.group || drain_rd_o.pair != drain_wr_o.pair)
  `TCMS_ASSERT(ReadDataKnown_A, read_valid_q && read_step_q.kind == BeatRead |-> !$isunknown
                                (drain_rdata_i))
  `TCMS_ASSERT(SequencerInDrain_A, seq_active_q |-> busy_q)
  `TCMS_ASSERT(DoneAfterData_A, drain_done_o |-> !seq_active_q && !read_valid_q && fifo_count == '0)
`endif

endmodule

// Drain testbench

module tb_tcms_drain;

  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned BurstBytes = BurstBeats * BeatBytes;
  localparam int unsigned TotalBursts = NumRows * RegionsPerRow;
  localparam int unsigned TotalBeats = NumRows * BeatsPerRow;
  localparam int unsigned PairsPerRegion = BurstBeats / (2 * BankGroups);
  localparam int unsigned ReadsPerRegion = PairsPerRegion * BankGroups;
  localparam int unsigned FixedLatency = 80;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned PageBytes = 4096;

  typedef logic [AxiDataWidth-1:0] beat_t;
  typedef logic [AxiAddrWidth-1:0] addr_t;
  typedef counter_t [CountersPerBeat-1:0][1:0] pair_data_t;

  `include "tb_tcms_common.svh"

  logic                                               drain_start;
  addr_t                                              base;
  drain_rd_t                                          drain_rd;
  pair_data_t                                         drain_rdata;
  drain_wr_t                                          drain_wr;
  logic       [       NumRows-1:0][RegionsPerRow-1:0] touched_bits;
  logic                                               touch_clr;
  row_t                                               touch_clr_row;
  region_t                                            touch_clr_region;
  logic       [    AxiIdWidth-1:0]                    awid;
  addr_t                                              awaddr;
  logic       [               7:0]                    awlen;
  logic       [               2:0]                    awsize;
  logic       [               1:0]                    awburst;
  logic       [               3:0]                    awcache;
  logic       [               2:0]                    awprot;
  logic                                               awvalid;
  logic                                               awready;
  beat_t                                              wdata;
  logic       [AxiDataWidth/8-1:0]                    wstrb;
  logic                                               wlast;
  logic                                               wvalid;
  logic                                               wready;
  logic       [    AxiIdWidth-1:0]                    bid;
  logic       [               1:0]                    bresp;
  logic                                               bvalid;
  logic                                               bready;
  logic                                               drain_done;
  logic                                               busy;
  logic                                               err_event;
  addr_t                                              err_addr;
  logic                                               image_bad;

  tcms_drain u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .test_en_i         (1'b0),
      .drain_start_i     (drain_start),
      .base_i            (base),
      .drain_rd_o        (drain_rd),
      .drain_rdata_i     (drain_rdata),
      .drain_wr_o        (drain_wr),
      .touched_i         (touched_bits),
      .touch_clr_o       (touch_clr),
      .touch_clr_row_o   (touch_clr_row),
      .touch_clr_region_o(touch_clr_region),
      .m_axi_awid_o      (awid),
      .m_axi_awaddr_o    (awaddr),
      .m_axi_awlen_o     (awlen),
      .m_axi_awsize_o    (awsize),
      .m_axi_awburst_o   (awburst),
      .m_axi_awcache_o   (awcache),
      .m_axi_awprot_o    (awprot),
      .m_axi_awvalid_o   (awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_wdata_o     (wdata),
      .m_axi_wstrb_o     (wstrb),
      .m_axi_wlast_o     (wlast),
      .m_axi_wvalid_o    (wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_bid_i       (bid),
      .m_axi_bresp_i     (bresp),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (bready),
      .drain_done_o      (drain_done),
      .busy_o            (busy),
      .err_event_o       (err_event),
      .err_addr_o        (err_addr),
      .image_bad_o       (image_bad)
  );

  // Test state
  int unsigned           drain_limit;
  longint unsigned       cycle;

  // Shadow copy as the core holds it, and the image it must produce
  counter_t              shadow          [NumRows] [  RowCounters];
  counter_t              expected        [NumRows] [  RowCounters];
  bit                    touched         [NumRows] [RegionsPerRow];
  bit                    pair_read       [NumRows] [   BankGroups] [PairWords];
  int unsigned           reads;
  int unsigned           zero_writes;
  int unsigned           touched_regions;

  // Memory behind the AXI4 slave
  beat_t                 image_mem       [ addr_t];
  addr_t                 aw_queue        [      $];
  beat_t                 w_beats         [      $];
  int unsigned           w_complete;
  int unsigned           w_beat_in_burst;
  longint unsigned       resp_due        [      $];
  logic            [1:0] resp_code       [      $];
  addr_t                 resp_addr       [      $];
  longint unsigned       last_due;
  int unsigned           aw_count;
  int unsigned           b_count;
  int unsigned           outstanding;
  int unsigned           max_outstanding;
  addr_t                 drain_base;
  bit                    aw_wait;
  addr_t                 aw_wait_addr;
  bit                    w_wait;
  beat_t                 w_wait_data;
  bit                    w_wait_last;
  longint unsigned       first_aw_cycle;
  longint unsigned       last_b_cycle;
  bit                    first_aw_seen;

  // Slave knobs
  int unsigned           aw_ready_pct;
  bit                    aw_waits_for_w;
  int unsigned           w_ready_pct;
  int unsigned           latency_min;
  int unsigned           latency_max;
  int unsigned           error_pct;
  int                    error_burst;
  int unsigned           resp_count;

  // Drain outcome
  addr_t                 err_expected    [      $];
  int unsigned           err_injected;
  int unsigned           err_seen;
  int unsigned           done_pulses;

  always_comb begin
    for (int r = 0; r < NumRows; r++) begin
      for (int g = 0; g < RegionsPerRow; g++) begin
        touched_bits[r][g] = touched[r][g];
      end
    end
  end

  assign bid = '0;

  // Counter index of one half of a drain access
  function automatic int unsigned counter_index(int unsigned group, int unsigned pair,
                                                int unsigned bank, int unsigned half);
    return (2 * pair + half) * BanksPerRow + CountersPerBeat * group + bank;
  endfunction

  function automatic int unsigned region_of(int unsigned group, int unsigned pair);
    return (2 * pair * BankGroups + group) / BurstBeats;
  endfunction

  // Core drain port: read data one cycle late, zero writes, touched bits
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_rdata <= 'x;
    end else begin
      drain_rdata <= 'x;
      if (drain_rd.valid) begin
        if (!touched[drain_rd.row][region_of(drain_rd.group, drain_rd.pair)]) begin
          $error("cycle %0d: read of row %0d group %0d pair %0d in an untouched region", cycle,
                 drain_rd.row, drain_rd.group, drain_rd.pair);
          errors++;
        end
        if (pair_read[drain_rd.row][drain_rd.group][drain_rd.pair]) begin
          $error("cycle %0d: row %0d group %0d pair %0d read twice", cycle, drain_rd.row,
                 drain_rd.group, drain_rd.pair);
          errors++;
        end
        if (drain_wr.valid && drain_wr.row == drain_rd.row && drain_wr.group == drain_rd.group
            && drain_wr.pair == drain_rd.pair) begin
          $error("cycle %0d: read and zero write of one pair word in one cycle", cycle);
          errors++;
        end
        pair_read[drain_rd.row][drain_rd.group][drain_rd.pair] = 1'b1;
        reads++;
        for (int c = 0; c < CountersPerBeat; c++) begin
          for (int h = 0; h < 2; h++) begin
            drain_rdata[c][h] <=
                shadow[drain_rd.row][counter_index(drain_rd.group, drain_rd.pair, c, h)];
          end
        end
      end
      if (drain_wr.valid) begin
        if (!pair_read[drain_wr.row][drain_wr.group][drain_wr.pair]) begin
          $error("cycle %0d: zero write before the read of row %0d group %0d pair %0d", cycle,
                 drain_wr.row, drain_wr.group, drain_wr.pair);
          errors++;
        end
        for (int c = 0; c < CountersPerBeat; c++) begin
          for (int h = 0; h < 2; h++) begin
            if (drain_wr.mask[c][h]) begin
              int unsigned index;
              index = counter_index(drain_wr.group, drain_wr.pair, c, h);
              if (shadow[drain_wr.row][index] == '0) begin
                $error("cycle %0d: zero write to a half that is already zero (row %0d index %0d)",
                       cycle, drain_wr.row, index);
                errors++;
              end
              shadow[drain_wr.row][index] = '0;
              zero_writes++;
            end
          end
        end
      end
      if (touch_clr) begin
        if (!touched[touch_clr_row][touch_clr_region]) begin
          $error("cycle %0d: clear of untouched region %0d of row %0d", cycle, touch_clr_region,
                 touch_clr_row);
          errors++;
        end
        for (int g = 0; g < BankGroups; g++) begin
          for (int p = 0; p < PairsPerRegion; p++) begin
            if (!pair_read[touch_clr_row][g][touch_clr_region*PairsPerRegion+p]) begin
              $error("cycle %0d: region %0d of row %0d cleared before its reads", cycle,
                     touch_clr_region, touch_clr_row);
              errors++;
            end
          end
        end
        touched[touch_clr_row][touch_clr_region] = 1'b0;
      end
    end
  end

  // AXI4 slave memory with latency, backpressure and error responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= '0;
      aw_queue.delete();
      w_beats.delete();
      resp_due.delete();
      resp_code.delete();
      resp_addr.delete();
      w_complete      = 0;
      w_beat_in_burst = 0;
      outstanding     = 0;
      aw_wait         = 1'b0;
      w_wait          = 1'b0;
      last_due        = 0;
    end else begin
      cycle++;

      // Check that a waiting request stays put
      if (aw_wait && !(awvalid && awaddr == aw_wait_addr)) begin
        $error("cycle %0d: AW request changed before its handshake", cycle);
        errors++;
      end
      if (w_wait && !(wvalid && wdata == w_wait_data && wlast == w_wait_last)) begin
        $error("cycle %0d: W beat changed before its handshake", cycle);
        errors++;
      end
      aw_wait      = awvalid && !awready;
      aw_wait_addr = awaddr;
      w_wait       = wvalid && !wready;
      w_wait_data  = wdata;
      w_wait_last  = wlast;

      // Address channel
      if (awvalid && !first_aw_seen) begin
        first_aw_seen  = 1'b1;
        first_aw_cycle = cycle;
      end
      if (awvalid && awready) begin
        if (awlen != 8'(BurstBeats - 1) || awsize != 3'(4) || awburst != 2'b01 || awcache != 4'b0010
            || awprot != '0 || awid != '0) begin
          $error("cycle %0d: burst attributes len %0d size %0d burst %0d cache %0d prot %0d id %0d",
                 cycle, awlen, awsize, awburst, awcache, awprot, awid);
          errors++;
        end
        if (awaddr != drain_base + addr_t'(aw_count) * BurstBytes) begin
          $error("cycle %0d: burst %0d at %h, expected %h", cycle, aw_count, awaddr,
                 drain_base + addr_t'(aw_count) * BurstBytes);
          errors++;
        end
        if ((awaddr % PageBytes) + BurstBytes > PageBytes) begin
          $error("cycle %0d: burst at %h crosses 4 KiB", cycle, awaddr);
          errors++;
        end
        aw_queue.push_back(awaddr);
        aw_count++;
        outstanding++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
        if (outstanding > DrainOutstanding) begin
          $error("cycle %0d: %0d bursts outstanding", cycle, outstanding);
          errors++;
        end
      end

      // Data channel
      if (wvalid && wready) begin
        if (wstrb != '1) begin
          $error("cycle %0d: write strobes %h", cycle, wstrb);
          errors++;
        end
        if (wlast != (w_beat_in_burst == BurstBeats - 1)) begin
          $error("cycle %0d: wlast %0d on beat %0d of a burst", cycle, wlast, w_beat_in_burst);
          errors++;
        end
        w_beats.push_back(wdata);
        if (w_beat_in_burst == BurstBeats - 1) begin
          w_beat_in_burst = 0;
          w_complete++;
        end else begin
          w_beat_in_burst++;
        end
      end

      // Store each complete burst and schedule its response in order
      while (aw_queue.size() > 0 && w_complete > 0) begin
        addr_t address;
        longint unsigned due;
        logic [1:0] code;
        address = aw_queue.pop_front();
        for (int i = 0; i < BurstBeats; i++) begin
          if (image_mem.exists(address + addr_t'(i * BeatBytes))) begin
            $error("cycle %0d: address %h written twice", cycle, address + addr_t'(i * BeatBytes));
            errors++;
          end
          image_mem[address+addr_t'(i*BeatBytes)] = w_beats.pop_front();
        end
        w_complete--;
        due = cycle + longint'($urandom_range(latency_max, latency_min));
        if (due < last_due) begin
          due = last_due;
        end
        last_due = due;
        code     = 2'b00;
        if ($urandom_range(99) < error_pct || resp_count == error_burst) begin
          code = $urandom_range(1) ? 2'b10 : 2'b11;
        end
        resp_due.push_back(due);
        resp_code.push_back(code);
        resp_addr.push_back(address);
        resp_count++;
      end

      // Response channel
      if (bvalid && bready) begin
        if (resp_code[0] != 2'b00) begin
          err_expected.push_back(resp_addr[0]);
          err_injected++;
        end
        void'(resp_due.pop_front());
        void'(resp_code.pop_front());
        void'(resp_addr.pop_front());
        outstanding--;
        b_count++;
        last_b_cycle = cycle;
      end

      // Check error events here, after the response that raises them is queued, because the
      // drain reports an error in the cycle of its response
      if (err_event) begin
        err_seen++;
        if (err_expected.size() == 0) begin
          $error("cycle %0d: error event at %h with no error response", cycle, err_addr);
          errors++;
        end else begin
          addr_t address;
          address = err_expected.pop_front();
          if (err_addr != address) begin
            $error("cycle %0d: error address %h, expected %h", cycle, err_addr, address);
            errors++;
          end
        end
      end
      if (!bvalid || bready) begin
        if (resp_due.size() > 0 && resp_due[0] <= cycle) begin
          bvalid <= 1'b1;
          bresp  <= resp_code[0];
        end else begin
          bvalid <= 1'b0;
          bresp  <= 'x;
        end
      end

      // AXI4 lets a slave wait for WVALID before it raises AWREADY. In that
      // mode the address of a burst is taken only once its data is offered.
      if (aw_waits_for_w) begin
        awready <= $urandom_range(99) < aw_ready_pct && aw_queue.size() == 0
                   && (wvalid || w_beats.size() != 0);
      end else begin
        awready <= $urandom_range(99) < aw_ready_pct;
      end
      wready <= $urandom_range(99) < w_ready_pct;
    end
  end

  // Drain results as they happen
  always @(posedge clk) begin
    if (rst_n) begin
      if (drain_done) begin
        done_pulses++;
      end
    end
  end

  // Outputs that reset holds low
  always @(posedge clk) begin
    if (!rst_n && (awvalid || wvalid || bready)) begin
      $error("cycle %0d: AXI4 valid or ready high in reset", cycle);
      errors++;
    end
  end

  // Fill the shadow copy: every touched region gets random counters
  task automatic fill_copy(int unsigned touch_pct, int unsigned nonzero_pct);
    touched_regions = 0;
    for (int r = 0; r < NumRows; r++) begin
      for (int region = 0; region < RegionsPerRow; region++) begin
        bit touch;
        touch = $urandom_range(99) < touch_pct;
        touched[r][region] = touch;
        if (touch) begin
          touched_regions++;
        end
        for (int k = 0; k < BurstBeats * CountersPerBeat; k++) begin
          int unsigned index;
          counter_t value;
          index = region * BurstBeats * CountersPerBeat + k;
          value = '0;
          if (touch && $urandom_range(99) < nonzero_pct) begin
            unique case ($urandom_range(
                3
            ))
              0: value = counter_t'($urandom_range(15, 1));
              1: value = CounterMax;
              default: value = counter_t'($urandom) | counter_t'(1);
            endcase
          end
          shadow[r][index] = value;
        end
      end
    end
  endtask

  function automatic addr_t random_base();
    addr_t value;
    unique case ($urandom_range(
        3
    ))
      0: value = '0;
      1: value = 64'h0000_0000_FFFF_F000;
      2: value = 64'hFFFF_FFFF_FFFC_0000;
      default: value = {32'($urandom), 32'($urandom)};
    endcase
    return value & ~addr_t'(PageBytes - 1);
  endfunction

  task automatic set_slave(int unsigned aw_pct, int unsigned w_pct, int unsigned lat_min,
                           int unsigned lat_max, int unsigned err_pct, int err_burst = -1);
    error_burst  = err_burst;
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
    latency_min  = lat_min;
    latency_max  = lat_max;
    error_pct    = err_pct;
  endtask

  // Clear the per-drain bookkeeping and start a drain
  task automatic start_drain(addr_t address);
    expected = shadow;
    for (int r = 0; r < NumRows; r++) begin
      for (int g = 0; g < BankGroups; g++) begin
        for (int p = 0; p < PairWords; p++) begin
          pair_read[r][g][p] = 1'b0;
        end
      end
    end
    image_mem.delete();
    err_expected.delete();
    reads           = 0;
    zero_writes     = 0;
    aw_count        = 0;
    b_count         = 0;
    resp_count      = 0;
    max_outstanding = 0;
    err_injected    = 0;
    err_seen        = 0;
    done_pulses     = 0;
    first_aw_seen   = 1'b0;
    drain_base      = address;
    @(negedge clk);
    drain_start = 1'b1;
    base        = address;
    @(negedge clk);
    drain_start = 1'b0;
    base        = 'x;
  endtask

  // Compare the image, the cleared copy and the bookkeeping
  task automatic check_drain(string name, bit measure);
    int unsigned mismatches;
    int unsigned nonzero_left;
    longint unsigned drain_cycles;
    mismatches = 0;
    for (int r = 0; r < NumRows; r++) begin
      for (int k = 0; k < BeatsPerRow; k++) begin
        addr_t address;
        beat_t beat;
        address = drain_base + addr_t'((r * BeatsPerRow + k) * BeatBytes);
        for (int c = 0; c < CountersPerBeat; c++) begin
          beat[32*c+:32] = expected[r][CountersPerBeat*k+c];
        end
        if (!image_mem.exists(address)) begin
          if (mismatches < 8) begin
            $error("%s: row %0d beat %0d (address %h) never written", name, r, k, address);
          end
          mismatches++;
        end else if (image_mem[address] !== beat) begin
          if (mismatches < 8) begin
            $error("%s: row %0d beat %0d (address %h) is %h, expected %h", name, r, k, address,
                   image_mem[address], beat);
          end
          mismatches++;
        end
      end
    end
    nonzero_left = 0;
    for (int r = 0; r < NumRows; r++) begin
      for (int i = 0; i < RowCounters; i++) begin
        if (shadow[r][i] != '0) begin
          nonzero_left++;
        end
      end
      for (int region = 0; region < RegionsPerRow; region++) begin
        if (touched[r][region]) begin
          $error("%s: region %0d of row %0d still touched", name, region, r);
          errors++;
        end
      end
    end
    if (mismatches != 0) begin
      $error("%s: %0d image beats wrong", name, mismatches);
      errors++;
    end
    if (nonzero_left != 0) begin
      $error("%s: %0d counters of the copy not cleared", name, nonzero_left);
      errors++;
    end
    if (image_mem.size() != TotalBeats) begin
      $error("%s: %0d beats written, expected %0d", name, image_mem.size(), TotalBeats);
      errors++;
    end
    if (aw_count != TotalBursts || b_count != TotalBursts) begin
      $error("%s: %0d addresses and %0d responses, expected %0d", name, aw_count, b_count,
             TotalBursts);
      errors++;
    end
    if (reads != touched_regions * ReadsPerRegion) begin
      $error("%s: %0d reads, expected %0d for %0d touched regions", name, reads,
             touched_regions * ReadsPerRegion, touched_regions);
      errors++;
    end
    if (done_pulses != 1) begin
      $error("%s: %0d done pulses", name, done_pulses);
      errors++;
    end
    if (err_seen != err_injected || err_expected.size() != 0) begin
      $error("%s: %0d error events for %0d error responses", name, err_seen, err_injected);
      errors++;
    end
    if (image_bad !== (err_injected != 0)) begin
      $error("%s: image_bad %b after %0d error responses", name, image_bad, err_injected);
      errors++;
    end
    if (busy) begin
      $error("%s: still busy after done", name);
      errors++;
    end
    drain_cycles = last_b_cycle - first_aw_cycle;
    $display(
        "[%0t] %s: %0d cycles, %0d touched regions, %0d reads, %0d zero writes, %0d error responses, up to %0d outstanding",
        $time, name, drain_cycles, touched_regions, reads, zero_writes, err_injected,
        max_outstanding);
    if (measure) begin
      if (drain_limit != 0) begin
        $display("Drain cycles at %0d-cycle latency without backpressure: %0d, limit %0d",
                 FixedLatency, drain_cycles, drain_limit);
        if (drain_cycles > drain_limit) begin
          $error("%s: drain took %0d cycles, limit %0d", name, drain_cycles, drain_limit);
          errors++;
        end
      end else begin
        $display("Drain cycles at %0d-cycle latency without backpressure: %0d (no limit given)",
                 FixedLatency, drain_cycles);
      end
    end
  endtask

  // Run one drain to its end under the cycle watchdog
  task automatic run_drain(string name, bit measure);
    longint unsigned start_cycle;
    start_drain(random_base());
    start_cycle = cycle;
    while (done_pulses == 0) begin
      @(negedge clk);
      if (cycle - start_cycle > WatchdogCycles) begin
        $error("%s: watchdog, no drain_done after %0d cycles", name, WatchdogCycles);
        $display("TEST FAILED: %0d errors", errors + 1);
        $finish;
      end
    end
    repeat (4) @(negedge clk);
    check_drain(name, measure);
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    for (int r = 0; r < NumRows; r++) begin
      for (int i = 0; i < RowCounters; i++) begin
        shadow[r][i] = '0;
      end
      for (int region = 0; region < RegionsPerRow; region++) begin
        touched[r][region] = 1'b0;
      end
    end
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  int unsigned rounds;
  longint unsigned abandon_at;

  initial begin
    string failure;
    if (!$value$plusargs("rounds=%d", rounds)) begin
      rounds = 3;
    end
    if (!$value$plusargs("drain_limit=%d", drain_limit)) begin
      drain_limit = 0;
    end
    aw_waits_for_w = $test$plusargs("aw_waits_for_w");
    if (aw_waits_for_w) begin
      $display("Slave holds AWREADY until the burst's write data is offered");
    end
    $display("Drain test: %0d rows of %0d counters, %0d bank groups, %0d bursts of %0d beats",
             NumRows, RowCounters, BankGroups, TotalBursts, BurstBeats);
    errors      = 0;
    cycle       = 0;
    drain_start = 1'b0;
    base        = '0;
    set_slave(100, 100, 1, 1, 0);

    // Assert reset with a falling edge, because a two-state random start sees no edge from X
    rst_n = 1'b1;
    #0.25;
    apply_reset(4);

    // Full copy at fixed latency without backpressure: the drain figure
    fill_copy(100, 90);
    set_slave(100, 100, FixedLatency, FixedLatency, 0);
    run_drain("dense, fixed latency", 1'b1);

    // Empty copy: zero beats only, no reads
    fill_copy(0, 0);
    set_slave(70, 70, 1, 40, 0);
    run_drain("empty", 1'b0);

    // Sparse regions with random latency and backpressure
    fill_copy(30, 50);
    set_slave(60, 50, 1, 120, 0);
    run_drain("sparse, backpressure", 1'b0);

    // Touched regions that hold only zeros
    fill_copy(50, 0);
    set_slave(80, 80, 1, 20, 0);
    run_drain("touched zeros", 1'b0);

    // Error responses mid-drain
    fill_copy(70, 70);
    set_slave(50, 60, 1, 100, 10, $urandom_range(TotalBursts - 1));
    run_drain("error responses", 1'b0);

    // A clean drain clears the bad-image flag
    fill_copy(40, 60);
    set_slave(90, 90, 1, 10, 0);
    run_drain("clean after errors", 1'b0);

    // Reset in mid-drain abandons it
    fill_copy(80, 80);
    set_slave(70, 70, 1, 60, 5);
    start_drain(random_base());
    abandon_at = cycle + longint'($urandom_range(TotalBeats / 2 + 2, 2));
    while (cycle < abandon_at) begin
      @(negedge clk);
    end
    $display("[%0t] reset in mid-drain after %0d responses", $time, b_count);
    apply_reset(3);
    if (busy || awvalid || wvalid) begin
      $error("drain still active after reset");
      errors++;
    end
    fill_copy(60, 60);
    set_slave(70, 70, 1, 60, 0);
    run_drain("after reset", 1'b0);

    // Random mixes
    for (int i = 0; i < rounds; i++) begin
      fill_copy($urandom_range(100), $urandom_range(100));
      set_slave($urandom_range(100, 20), $urandom_range(100, 20), 1, $urandom_range(150, 1),
                $urandom_range(1) ? 0 : $urandom_range(20));
      run_drain($sformatf("random %0d", i), 1'b0);
    end

    failure = $sformatf("%0d errors", errors);
    finish_test(errors == 0, failure);
  end

endmodule

// AXI4 write-only slave memory

module tcms_axi_mem_bfm #(
    parameter int unsigned Seed           = 11,
    parameter int unsigned MaxOutstanding = 8
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [  3:0] awid_i,
    input  logic [ 63:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic [  3:0] awcache_i,
    input  logic [  2:0] awprot_i,
    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [127:0] wdata_i,
    input  logic [ 15:0] wstrb_i,
    input  logic         wlast_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    output logic [  3:0] bid_o,
    output logic [  1:0] bresp_o,
    output logic         bvalid_o,
    input  logic         bready_i
);

  import tcms_top_tb_pkg::*;

  localparam int unsigned BurstBeatCount = 16;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned PageBytes = 4096;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  typedef struct {
    logic [63:0]     addr;
    longint unsigned number;
  } burst_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    longint unsigned number;
  } response_t;

  // Settings
  int unsigned             latency_min = 1;
  int unsigned             latency_max = 1;
  int unsigned             aw_stall_percent = 0;
  int unsigned             w_stall_percent = 0;
  int unsigned             b_stall_percent = 0;
  bit                      slverr_burst             [longint unsigned];
  logic            [  1:0] error_burst              [longint unsigned];
  bit                      aw_wait_each = 1'b0;
  bit                      w_wait_each = 1'b0;
  bit                      aw_waits_for_w = 1'b0;
  bit                      held_response_valid = 1'b0;
  longint unsigned         held_response;
  longint unsigned         held_response_until;

  // Stored image, one entry per 16-byte beat
  logic            [127:0] memory                   [longint unsigned];

  // State and statistics
  longint unsigned         cycle = 0;
  longint unsigned         aw_count = 0;
  longint unsigned         w_beats = 0;
  longint unsigned         b_count = 0;
  longint unsigned         b_errors = 0;
  longint unsigned         aw_since_reset = 0;
  longint unsigned         w_since_reset = 0;
  longint unsigned         w_bursts_started = 0;
  int unsigned             outstanding_peak = 0;
  int unsigned             outstanding = 0;
  int unsigned             errors = 0;
  burst_t                  address_queue            [$];
  logic            [127:0] beat_queue               [$];
  int unsigned             beats_in_burst = 0;
  int unsigned             complete_data_bursts = 0;
  response_t               response_queue           [$];
  tb_random                rng = new(Seed);
  burst_t                  burst;
  response_t               response;

  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    bvalid_o  = 1'b0;
    bresp_o   = RespOkay;
    bid_o     = '0;
  end

  function automatic void set_latency(int unsigned minimum, int unsigned maximum);
    latency_min = minimum;
    latency_max = maximum;
  endfunction

  function automatic void set_stalls(int unsigned aw_percent, int unsigned w_percent,
                                     int unsigned b_percent);
    aw_stall_percent = aw_percent;
    w_stall_percent  = w_percent;
    b_stall_percent  = b_percent;
  endfunction

  // Hold the response of one burst until a cycle of this model's count
  function automatic void hold_response(longint unsigned burst_number, longint unsigned until_cycle);
    held_response_valid = 1'b1;
    held_response = burst_number;
    held_response_until = until_cycle;
  endfunction

  function automatic void inject_slverr(longint unsigned burst_number);
    slverr_burst[burst_number] = 1'b1;
  endfunction

  // Answer one burst with any response code
  function automatic void inject_response(longint unsigned burst_number, logic [1:0] resp);
    error_burst[burst_number] = resp;
  endfunction

  function automatic logic [1:0] response_of(longint unsigned burst_number);
    if (error_burst.exists(burst_number)) return error_burst[burst_number];
    return slverr_burst.exists(burst_number) ? RespSlvErr : RespOkay;
  endfunction

  // Every burst whose address came since reset has all its data and no more
  function automatic bit data_matches_addresses();
    return w_since_reset == BurstBeatCount * aw_since_reset;
  endfunction

  function automatic logic [31:0] read_word(logic [63:0] addr);
    longint unsigned beat;
    beat = longint'(addr >> 4);
    if (!memory.exists(beat)) begin
      return 32'hDEAD_BEEF;
    end
    return memory[beat][32*addr[3:2]+:32];
  endfunction

  function automatic bit beat_written(logic [63:0] addr);
    return memory.exists(longint'(addr >> 4));
  endfunction

  function automatic void clear_memory();
    memory.delete();
  endfunction

  function automatic void fail(string text);
    if (errors < 20) begin
      $error("axi memory: %s", text);
    end
    errors++;
  endfunction

  // Check what the slave can see of the burst rules
  function automatic void check_address();
    if (awlen_i != 8'(BurstBeatCount - 1)) fail($sformatf("awlen %0d", awlen_i));
    if (awsize_i != 3'd4) fail($sformatf("awsize %0d", awsize_i));
    if (awburst_i != 2'b01) fail($sformatf("awburst %0d", awburst_i));
    if (awid_i != '0) fail($sformatf("awid %0d", awid_i));
    if (awcache_i != 4'd2) fail($sformatf("awcache %0d", awcache_i));
    if (awprot_i != '0) fail($sformatf("awprot %0d", awprot_i));
    if (awaddr_i[3:0] != '0) fail($sformatf("unaligned awaddr 0x%h", awaddr_i));
    if ((awaddr_i % PageBytes) + BurstBeatCount * BeatBytes > PageBytes) begin
      fail($sformatf("burst at 0x%h crosses 4 KiB", awaddr_i));
    end
  endfunction

  function automatic int unsigned draw_latency();
    return latency_min + rng.below(latency_max - latency_min + 1);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b1;
      wready_o  <= 1'b1;
      bvalid_o  <= 1'b0;
      bresp_o   <= RespOkay;
      address_queue.delete();
      beat_queue.delete();
      response_queue.delete();
      beats_in_burst = 0;
      complete_data_bursts = 0;
      outstanding = 0;
      aw_since_reset = 0;
      w_since_reset = 0;
      w_bursts_started = 0;
    end else begin
      cycle++;

      // Address channel
      if (awvalid_i && awready_o) begin
        check_address();
        address_queue.push_back('{addr: awaddr_i, number: aw_count});
        aw_count++;
        aw_since_reset++;
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
        if (outstanding > MaxOutstanding) begin
          fail($sformatf("%0d bursts outstanding", outstanding));
        end
      end

      // Data channel
      if (wvalid_i && wready_o) begin
        if (wstrb_i != '1) fail($sformatf("wstrb 0x%h", wstrb_i));
        beat_queue.push_back(wdata_i);
        w_beats++;
        w_since_reset++;
        if (beats_in_burst == 0) w_bursts_started++;
        beats_in_burst++;
        if (wlast_i != (beats_in_burst == BurstBeatCount)) begin
          fail($sformatf("wlast %0d on beat %0d", wlast_i, beats_in_burst));
        end
        if (beats_in_burst == BurstBeatCount) begin
          beats_in_burst = 0;
          complete_data_bursts++;
        end
      end

      // Store a burst once its address and all its data are in
      while (address_queue.size() != 0 && complete_data_bursts != 0) begin
        burst = address_queue.pop_front();
        for (int unsigned beat = 0; beat < BurstBeatCount; beat++) begin
          memory[longint'(burst.addr>>4)+beat] = beat_queue.pop_front();
        end
        complete_data_bursts--;
        response_queue.push_back('{due: cycle + draw_latency(),
                                 resp: response_of(burst.number),
                                 number: burst.number});
      end

      // Response channel, in order
      if (bvalid_o && bready_i) begin
        b_count++;
        outstanding--;
        if (bresp_o != RespOkay) begin
          b_errors++;
        end
      end
      if (!bvalid_o || bready_i) begin
        if (response_queue.size() != 0 && response_queue[0].due <= cycle &&
            !(held_response_valid && response_queue[0].number == held_response &&
              cycle < held_response_until) && !rng.chance(b_stall_percent)) begin
          response = response_queue.pop_front();
          bvalid_o <= 1'b1;
          bresp_o  <= response.resp;
        end else begin
          bvalid_o <= 1'b0;
          bresp_o  <= RespOkay;
        end
      end

      // In the wait-each modes every transfer waits one cycle with valid high.
      // AXI4 lets a slave wait for WVALID before it raises AWREADY, and the
      // wait-for-data mode does so for every burst.
      if (aw_waits_for_w) begin
        awready_o <= wvalid_i || w_bursts_started > aw_since_reset;
      end else if (aw_wait_each) begin
        awready_o <= awvalid_i && !awready_o;
      end else begin
        awready_o <= !rng.chance(aw_stall_percent);
      end
      if (w_wait_each) begin
        wready_o <= wvalid_i && !wready_o;
      end else begin
        wready_o <= !rng.chance(w_stall_percent);
      end
    end
  end

  // Handshake stability
  property p_stable_until_ready(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  AwStable :
  assert property (p_stable_until_ready(
      awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i}
  ))
  else $error("axi memory: AW changed before its handshake");
  WStable :
  assert property (p_stable_until_ready(wvalid_i, wready_o, {wdata_i, wstrb_i, wlast_i}))
  else $error("axi memory: W changed before its handshake");

  // Fixed burst fields; bursts of 256 bytes from a 4 KiB-aligned base
  AwFields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      awvalid_i |-> awlen_i == 8'(BurstBeatCount - 1) && awsize_i == 3'd4 && awburst_i == 2'b01 &&
      awid_i == '0 && awcache_i == 4'd2 && awprot_i == '0 && awaddr_i[7:0] == '0)
  else $error("axi memory: burst fields 0x%h len %0d size %0d burst %0d", awaddr_i, awlen_i,
              awsize_i, awburst_i);

  WStrobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |-> wstrb_i == '1)
  else $error("axi memory: wstrb 0x%h", wstrb_i);

  HandshakesKnown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({awvalid_i, wvalid_i, bready_i}) &&
      (!awvalid_i || !$isunknown(awaddr_i)) && (!wvalid_i || !$isunknown({wdata_i, wlast_i})))
  else $error("axi memory: unknown valid, ready or payload");

  // Count beats apart from the model so that WLAST is checked on every valid beat
  logic [4:0] beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (wvalid_i && wready_o) begin
      beat_q <= wlast_i ? '0 : beat_q + 5'd1;
    end
  end

  WLastOnLastBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wvalid_i |-> wlast_i == (beat_q == 5'(BurstBeatCount - 1)))
  else $error("axi memory: wlast %0d on beat %0d", wlast_i, beat_q + 1);

  NoBeatBeyondLast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q < 5'(BurstBeatCount))
  else $error("axi memory: write data beyond WLAST");

endmodule

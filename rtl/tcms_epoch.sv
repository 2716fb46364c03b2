// Epoch manager

`include "tcms_assert.svh"

module tcms_epoch
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    localparam int unsigned RegWidth = 32
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    input  logic                  timer_en_i,
    input  logic                  tick_en_i,
    input  logic   [RegWidth-1:0] period_i,
    input  logic                  swap_cmd_i,
    input  logic                  epoch_tick_i,
    input  logic                  clearing_i,
    output logic                  marker_req_o,
    input  logic                  marker_take_i,
    input  logic                  flush_done_i,
    output logic                  drain_start_o,
    input  logic                  drain_done_i,
    input  logic                  marker_seen_i,
    output epoch_t                epoch_o,
    output logic                  swap_busy_o,
    output logic                  held_o,
    output logic                  held_event_o,
    output logic                  swap_event_o,
    output logic                  draining_o
);

  localparam int unsigned TimerWidth = $clog2(MaxPeriod + 1);

  typedef logic [TimerWidth-1:0] timer_t;

  timer_t timer_q;
  timer_t timer_d;
  logic   timer_run;
  logic   timer_req;
  logic   tick_sync;
  logic   tick_prev_q;
  logic   tick_req;
  logic   request;
  logic   marker_req_q;
  logic   marker_req_d;
  logic   busy_q;
  logic   busy_d;
  logic   drain_seen_q;
  logic   marker_seen_q;
  logic   swap_ending;
  logic   busy_now;
  logic   start_swap;
  logic   held_q;
  logic   held_d;
  logic   held_after_clear;
  logic   drain_start_q;
  logic   draining_q;
  epoch_t epoch_q;

  // Epoch timer
  assign timer_run = enable_i && timer_en_i;
  assign timer_req = timer_run && (RegWidth'(timer_q) + 1'b1 >= period_i);

  always_comb begin
    timer_d = timer_q;
    if (marker_take_i || timer_req) begin
      timer_d = '0;
    end else if (timer_run) begin
      timer_d = timer_q + 1'b1;
    end
  end

  // Synchronize the external tick and find its rising edge. The synchronizer
  // and the edge flop leave reset high, so a tick held high through reset is
  // not taken for an edge until it has been seen low.
  tcms_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_tick_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (epoch_tick_i),
      .q_o   (tick_sync)
  );

  assign tick_req = tick_en_i && tick_sync && !tick_prev_q;

  // Merge the sources of one cycle
  assign request = timer_req || swap_cmd_i || tick_req;

  // The swap ends once the drain is done and the marker has left the reporter
  assign swap_ending = busy_q && (drain_seen_q || drain_done_i) && (marker_seen_q || marker_seen_i);
  assign busy_now = (busy_q && !swap_ending) || marker_take_i;

  // Start a swap, or hold the request behind the one in progress
  assign start_swap = (request || held_q) && !busy_now && !clearing_i && !marker_req_q;
  assign held_event_o = request && (busy_now || clearing_i || held_q);

  always_comb begin
    held_d = held_q;
    if (start_swap) begin
      held_d = 1'b0;
    end else if (held_event_o) begin
      held_d = 1'b1;
    end else if (marker_take_i) begin
      held_d = 1'b0;
    end
  end

  // Request the marker of a swap held over the clear in the first cycle after
  // it, so that the intake takes it ahead of the updates that waited
  assign held_after_clear = held_q && !busy_q && !clearing_i;

  // Marker request until the intake takes it
  always_comb begin
    marker_req_d = marker_req_q;
    if (marker_take_i) begin
      marker_req_d = 1'b0;
    end else if (start_swap) begin
      marker_req_d = 1'b1;
    end
  end

  // Swap in progress
  always_comb begin
    busy_d = busy_q;
    if (marker_take_i) begin
      busy_d = 1'b1;
    end else if (swap_ending) begin
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q       <= '0;
      tick_prev_q   <= 1'b1;
      marker_req_q  <= 1'b0;
      busy_q        <= 1'b0;
      drain_seen_q  <= 1'b0;
      marker_seen_q <= 1'b0;
      held_q        <= 1'b0;
      drain_start_q <= 1'b0;
      draining_q    <= 1'b0;
      epoch_q       <= '0;
    end else begin
      timer_q      <= timer_d;
      tick_prev_q  <= tick_sync;
      marker_req_q <= marker_req_d;
      busy_q       <= busy_d;
      held_q       <= held_d;

      // Track both ends of the swap
      if (marker_take_i) begin
        drain_seen_q  <= 1'b0;
        marker_seen_q <= 1'b0;
      end else begin
        if (busy_q && drain_done_i) begin
          drain_seen_q <= 1'b1;
        end
        if (busy_q && marker_seen_i) begin
          marker_seen_q <= 1'b1;
        end
      end

      // Start the drain once the flush is done
      drain_start_q <= flush_done_i;
      if (drain_start_q) begin
        draining_q <= 1'b1;
      end else if (drain_done_i) begin
        draining_q <= 1'b0;
      end

      // Count epochs at the marker
      if (marker_take_i) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign marker_req_o  = marker_req_q || held_after_clear;
  assign drain_start_o = drain_start_q;
  assign epoch_o       = epoch_q;
  assign swap_busy_o   = busy_q || marker_take_i;
  assign held_o        = held_q;
  assign swap_event_o  = marker_take_i;
  assign draining_o    = draining_q || drain_start_q;

  // Protocol checks
  `TCMS_ASSERT_KNOWN(TakeKnown_A, marker_take_i)
  `TCMS_ASSERT(TakeOnRequest_A, marker_take_i |-> marker_req_o)
  `TCMS_ASSERT(ReqHeld_A, marker_req_q && !marker_take_i |=> marker_req_q)
  `TCMS_ASSERT(OneSwapAtOnce_A, marker_req_q |-> !busy_q)
  `TCMS_ASSERT(FlushInSwap_A, flush_done_i |-> busy_q && !drain_seen_q)
  `TCMS_ASSERT(DrainDoneInSwap_A, drain_done_i |-> busy_q && !drain_seen_q)
  `TCMS_ASSERT(SeenInSwap_A, marker_seen_i |-> busy_q && !marker_seen_q)
  `TCMS_ASSERT(HeldProceeds_A, held_q |-> busy_q || clearing_i || start_swap || marker_take_i)
  `TCMS_ASSERT(TimerInRange_A, timer_q <= timer_t'(MaxPeriod))

endmodule

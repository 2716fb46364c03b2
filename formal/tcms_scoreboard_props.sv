// Issue queue and credit properties for simulation

`include "tcms_assert.svh"

module tcms_scoreboard_props
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
  import tcms_sb_pkg::*;
(
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic          [                      1:0] push_i,
    input logic          [$clog2(IssueQueueDepth):0] queue_free_i,
    input logic          [$clog2(IssueQueueDepth):0] queue_count_i,
    input window_count_t                             window_count_i,
    input credit_t                                   credit_i,
    input logic          [              SlotWidth:0] credit_return_i,
    input slot_count_t                               issued_i
);

  `TCMS_ASSERT(QueueNoOverflow_A, 32'(push_i[0]) + 32'(push_i[1]) <= 32'(queue_free_i))
  `TCMS_ASSERT(QueueCount_A, 32'(queue_count_i) + 32'(queue_free_i) == IssueQueueDepth)
  `TCMS_ASSERT(WindowBound_A, 32'(window_count_i) <= WindowDepth)
  `TCMS_ASSERT(
      CreditBound_A,
      32'(credit_i) + 32'(credit_return_i) >= 32'(issued_i) && 32'(credit_i) <= ReportFifoDepth)

endmodule

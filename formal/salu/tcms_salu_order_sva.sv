// Order checks of the stateful stage in simulation

module tcms_salu_order_sva
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    localparam int unsigned ApbAddrWidth = 12,
    localparam int unsigned RegWidth     = 32
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     req_valid_i,
    input logic                     req_ready_o,
    input logic  [  IndexWidth-1:0] req_index_i,
    input logic  [   ProgWidth-1:0] req_prog_i,
    input half_t                    req_a_i,
    input half_t                    req_b_i,
    input logic                     rsp_valid_o,
    input half_t                    rsp_result_o,
    input pred_t                    rsp_pred_o,
    input logic                     rsp_error_o,
    input logic  [ApbAddrWidth-1:0] paddr_i,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic  [    RegWidth-1:0] pwdata_i,
    input logic  [    RegWidth-1:0] prdata_o,
    input logic                     pready_o,
    input logic                     pslverr_o,
    // STATUS.READY, STATUS.BUSY and CPU_RDATA as the registers show them
    input logic                     array_ready,
    input logic                     busy,
    input word_t                    cpu_rdata
);

  logic       exp_valid;
  half_t      exp_result;
  pred_t      exp_pred;
  logic       exp_error;
  word_t      exp_rdata;
  logic       exp_busy;
  logic       cmd_write;
  logic       cmd_refused;
  logic       op_valid;
  op_kind_e   op_kind;
  word_addr_t op_word;
  logic       op_changes;
  logic       apply_moves;
  word_t      exp_array;
  action_t    exp_action;
  half_t      exp_old_lo;
  half_t      exp_old_hi;
  half_t      exp_alu_lo;
  half_t      exp_alu_hi;
  pred_t      exp_pred_now;
  half_t      exp_new_lo;
  half_t      exp_new_hi;
  half_t      exp_result_now;
  logic       rdata_read;

  tcms_salu_ref #(
      .PeekWords(1)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .accept_i     (req_valid_i && req_ready_o),
      .req_index_i  (req_index_i),
      .req_prog_i   (req_prog_i),
      .req_a_i      (req_a_i),
      .req_b_i      (req_b_i),
      .paddr_i      (paddr_i),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .pwdata_i     (pwdata_i),
      .pready_i     (pready_o),
      .ready_i      (array_ready),
      .rsp_valid_o  (exp_valid),
      .rsp_result_o (exp_result),
      .rsp_pred_o   (exp_pred),
      .rsp_error_o  (exp_error),
      .rdata_o      (exp_rdata),
      .busy_o       (exp_busy),
      .cmd_write_o  (cmd_write),
      .cmd_refused_o(cmd_refused),
      .op_valid_o   (op_valid),
      .op_kind_o    (op_kind),
      .op_word_o    (op_word),
      .op_changes_o (op_changes),
      .apply_moves_o(apply_moves),
      .action_o     (exp_action),
      .old_lo_o     (exp_old_lo),
      .old_hi_o     (exp_old_hi),
      .alu_lo_o     (exp_alu_lo),
      .alu_hi_o     (exp_alu_hi),
      .pred_o       (exp_pred_now),
      .new_lo_o     (exp_new_lo),
      .new_hi_o     (exp_new_hi),
      .result_o     (exp_result_now),
      .array_o      (exp_array)
  );

  // Read of CPU_RDATA_LO or CPU_RDATA_HI in its access cycle
  assign rdata_read = psel_i && penable_i && pready_o && !pwrite_i &&
      paddr_i[ApbAddrWidth-1:2] inside {10'(12'h02C >> 2), 10'(12'h030 >> 2)};

  OrderResponseValid_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o == exp_valid)
  else $error("response valid differs from the sequential model");

  OrderResponse_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exp_valid |-> rsp_result_o == exp_result && rsp_pred_o == exp_pred
                    && rsp_error_o == exp_error)
  else
    $error(
        "response %h pred %h error %b, model %h pred %h error %b",
        $sampled(
            rsp_result_o
        ),
        $sampled(
            rsp_pred_o
        ),
        $sampled(
            rsp_error_o
        ),
        $sampled(
            exp_result
        ),
        $sampled(
            exp_pred
        ),
        $sampled(
            exp_error
        )
    );

  OrderReadData_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpu_rdata == exp_rdata)
  else $error("CPU read data %h, model %h", $sampled(cpu_rdata), $sampled(exp_rdata));

  OrderReadPort_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdata_read |-> prdata_o == (paddr_i[4] ? exp_rdata[WordWidth-1:HalfWidth]
                                             : exp_rdata[HalfWidth-1:0]))
  else $error("CPU_RDATA read %h, model %h", $sampled(prdata_o), $sampled(exp_rdata));

  OrderBusy_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == exp_busy)
  else $error("STATUS.BUSY %b, model %b", $sampled(busy), $sampled(exp_busy));

  OrderCmdRefused_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_write |-> pslverr_o == cmd_refused)
  else $error("CMD write error %b, model %b", $sampled(pslverr_o), $sampled(cmd_refused));

  // Leave the op report to the formal harness
  logic unused_op;
  assign unused_op = ^{op_valid, op_kind, op_word, op_changes, apply_moves, exp_array, exp_action, exp_old_lo,
                      exp_old_hi, exp_alu_lo, exp_alu_hi, exp_pred_now, exp_new_lo, exp_new_hi,
                      exp_result_now};

endmodule

// Stateful stage top level

`include "tcms_assert.svh"

module tcms_salu_top
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    localparam int unsigned ApbAddrWidth = 12,
    localparam int unsigned RegWidth     = 32,
    localparam int unsigned ApbStrbWidth = RegWidth / 8,
    localparam int unsigned ApbProtWidth = 3
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    test_en_i,
    // Requests
    input  logic                    req_valid_i,
    output logic                    req_ready_o,
    input  logic [  IndexWidth-1:0] req_index_i,
    input  logic [   ProgWidth-1:0] req_prog_i,
    input  logic [   HalfWidth-1:0] req_a_i,
    input  logic [   HalfWidth-1:0] req_b_i,
    // Responses
    output logic                    rsp_valid_o,
    output logic [   HalfWidth-1:0] rsp_result_o,
    output logic [   PredWidth-1:0] rsp_pred_o,
    output logic                    rsp_error_o,
    // Registers
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [    RegWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [ApbProtWidth-1:0] pprot_i,
    output logic [    RegWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o
);

  // Request payload held in the input register
  typedef struct packed {
    index_t    index;
    prog_num_t prog;
    half_t     a;
    half_t     b;
  } request_payload_t;

  // Input register and ready
  logic                                accept;
  logic                                ready_d;
  logic                                ready_q;
  logic                                req_valid_q;
  logic                                req_clk;
  request_payload_t                    req_payload_d;
  request_payload_t                    req_payload_q;
  request_t                            req_q;

  // Programs
  prog_t                               stage;
  logic                                apply;
  prog_num_t                           apply_prog;
  logic                                apply_ok;
  logic                                stall;
  prog_t                               table_q          [Programs];

  // Pipeline
  op_t                                 op_r;
  hazard_op_t                          op_m;
  logic                                ram_re;
  word_addr_t                          ram_raddr;
  word_t                               ram_rdata;
  logic                                ram_we;
  word_addr_t                          ram_waddr;
  word_t                               ram_wdata;
  logic             [             1:0] ram_wmask;
  response_t                           rsp;

  // Array
  logic                                array_ready;
  logic                                array_ready_next;
  logic                                ram_read;
  logic                                ram_write;

  // CPU access
  cpu_cmd_t                            cmd;
  logic             [CpuWaitWidth-1:0] cpu_wait;
  cpu_op_t                             cpu_op;
  cpu_done_t                           cpu_done;
  logic                                hold;
  logic                                bubble;
  logic                                busy;
  word_t                               cpu_rdata;
  logic                                cpu_done_event;

  // Accept a request while ready
  assign accept  = req_valid_i && ready_q;

  // Raise ready once the clear is done, outside bubbles and region windows
  assign ready_d = array_ready_next && !stall && !hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q     <= 1'b0;
      req_valid_q <= 1'b0;
    end else begin
      ready_q     <= ready_d;
      req_valid_q <= accept;
    end
  end

  // Hold the accepted request in D
  assign req_payload_d = '{index: req_index_i, prog: req_prog_i, a: req_a_i, b: req_b_i};

  tcms_clock_gate u_req_gate (
      .clk_i    (clk_i),
      .en_i     (accept),
      .test_en_i(test_en_i),
      .clk_o    (req_clk)
  );

  tcms_pipe_reg #(
      .T(request_payload_t)
  ) u_req (
      .clk_i(req_clk),
      .en_i (accept),
      .d_i  (req_payload_d),
      .q_o  (req_payload_q)
  );

  assign req_q = '{
          valid: req_valid_q,
          index: req_payload_q.index,
          prog: req_payload_q.prog,
          a: req_payload_q.a,
          b: req_payload_q.b
      };

  // Decode and program table
  tcms_salu_decode u_decode (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .req_i       (req_q),
      .cpu_i       (cpu_op),
      .op_r_o      (op_r),
      .stage_i     (stage),
      .apply_i     (apply),
      .apply_prog_i(apply_prog),
      .apply_ok_o  (apply_ok),
      .stall_o     (stall),
      .table_o     (table_q)
  );

  // Hazard compares and read issue
  tcms_salu_hazard u_hazard (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .op_r_i     (op_r),
      .ram_re_o   (ram_re),
      .ram_raddr_o(ram_raddr),
      .op_m_o     (op_m)
  );

  // Execute stages and write back
  tcms_salu_execute u_execute (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_en_i  (test_en_i),
      .op_m_i     (op_m),
      .ram_rdata_i(ram_rdata),
      .ram_we_o   (ram_we),
      .ram_waddr_o(ram_waddr),
      .ram_wdata_o(ram_wdata),
      .ram_wmask_o(ram_wmask),
      .rsp_o      (rsp),
      .cpu_done_o (cpu_done)
  );

  // Register array
  tcms_salu_array u_array (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ram_re_i    (ram_re),
      .ram_raddr_i (ram_raddr),
      .ram_rdata_o (ram_rdata),
      .ram_we_i    (ram_we),
      .ram_waddr_i (ram_waddr),
      .ram_wdata_i (ram_wdata),
      .ram_wmask_i (ram_wmask),
      .ready_o     (array_ready),
      .ready_next_o(array_ready_next),
      .read_o      (ram_read),
      .write_o     (ram_write)
  );

  // CPU access
  tcms_salu_access u_access (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .test_en_i (test_en_i),
      .cmd_i     (cmd),
      .cpu_wait_i(cpu_wait),
      .accept_i  (accept),
      .cpu_o     (cpu_op),
      .hold_o    (hold),
      .bubble_o  (bubble),
      .cpu_done_i(cpu_done),
      .busy_o    (busy),
      .rdata_o   (cpu_rdata),
      .done_o    (cpu_done_event)
  );

  // Registers
  tcms_salu_regs u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en_i),
      .paddr_i     (paddr_i),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .pwdata_i    (pwdata_i),
      .pstrb_i     (pstrb_i),
      .pprot_i     (pprot_i),
      .prdata_o    (prdata_o),
      .pready_o    (pready_o),
      .pslverr_o   (pslverr_o),
      .irq_o       (irq_o),
      .stage_o     (stage),
      .apply_o     (apply),
      .apply_prog_o(apply_prog),
      .apply_ok_i  (apply_ok),
      .table_i     (table_q),
      .cmd_o       (cmd),
      .cpu_wait_o  (cpu_wait),
      .ready_i     (array_ready),
      .busy_i      (busy),
      .rdata_i     (cpu_rdata),
      .done_i      (cpu_done_event),
      .request_i   (accept),
      .ram_read_i  (ram_read),
      .ram_write_i (ram_write),
      .error_i     (rsp.valid && rsp.error),
      .bubble_i    (bubble)
  );

  // Drive the ports
  assign req_ready_o  = ready_q;
  assign rsp_valid_o  = rsp.valid;
  assign rsp_result_o = rsp.result;
  assign rsp_pred_o   = rsp.pred;
  assign rsp_error_o  = rsp.error;

  // Port checks
  `TCMS_ASSERT(ReadyFromRegister_A, req_ready_o == $past(ready_d) || !$past(rst_ni))
  `TCMS_ASSERT(ReadyAfterClear_A, req_ready_o |-> array_ready)
  `TCMS_ASSERT(CpuNotWithRequest_A, !(cpu_op.valid && req_q.valid))
  `TCMS_ASSERT(CpuOnlyWhenReady_A, cpu_op.valid |-> array_ready)
  `TCMS_ASSERT_KNOWN(ReadyKnown_A, req_ready_o)
  `TCMS_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `TCMS_ASSERT_KNOWN(PreadyKnown_A, pready_o)
  `TCMS_ASSERT_KNOWN(PslverrKnown_A, pslverr_o)
  `TCMS_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `TCMS_ASSERT_KNOWN(RequestValidKnown_A, req_valid_i)
  `TCMS_ASSERT(RspKnown_A, rsp_valid_o |-> !$isunknown({rsp_result_o, rsp_pred_o, rsp_error_o}))
  `TCMS_ASSERT(AcceptedKnown_A, accept |-> !$isunknown({req_index_i, req_prog_i}))
  `TCMS_ASSERT(ErrorResponseEmpty_A,
               rsp_valid_o && rsp_error_o |-> rsp_result_o == '0 && rsp_pred_o == '0)
  `TCMS_ASSERT(PredOneHot_A, rsp_valid_o && !rsp_error_o |-> $onehot(rsp_pred_o))
  `TCMS_COVER(BackToBack_C, accept && req_valid_q)
  `TCMS_COVER(CpuOp_C, cpu_op.valid)

  `TCMS_ASSERT_INIT(FixedLatency_A, Latency == 6)

`ifdef TCMS_SVA_ON
  // Follow every acceptance to its response cycle
  logic [Latency-1:0] accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= {accepted_q[Latency-2:0], accept};
    end
  end

  `TCMS_ASSERT(ResponseAtLatency_A, accepted_q[Latency-1] |-> rsp_valid_o)
  `TCMS_ASSERT(NoResponseWithoutRequest_A, rsp_valid_o |-> accepted_q[Latency-1])
`endif

endmodule

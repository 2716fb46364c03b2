// Stateful stage CPU access

`include "tcms_assert.svh"

module tcms_salu_access
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_en_i,
    // Command from the registers
    input  cpu_cmd_t                     cmd_i,
    input  logic      [CpuWaitWidth-1:0] cpu_wait_i,
    // Slot use
    input  logic                         accept_i,
    output cpu_op_t                      cpu_o,
    output logic                         hold_o,
    output logic                         bubble_o,
    // Completion
    input  cpu_done_t                    cpu_done_i,
    output logic                         busy_o,
    output word_t                        rdata_o,
    output logic                         done_o
);

  typedef logic [FillCountWidth-1:0] count_t;
  typedef logic [CpuWaitWidth-1:0] wait_t;
  typedef logic [CpuWaitWidth:0] wait_sum_t;

  // Payload of the op in D
  typedef struct packed {
    word_addr_t word;
    logic       last;
  } slot_t;

  logic       start;
  op_kind_e   start_kind;
  logic       enter;
  logic       more;
  logic       waited_out;

  // Command state
  logic       pending_q;
  logic       pending_d;
  op_kind_e   kind_q;
  word_addr_t addr_q;
  word_addr_t addr_d;
  count_t     left_q;
  count_t     left_d;
  wait_t      wait_q;
  wait_t      wait_d;
  wait_t      limit_q;
  logic       busy_q;
  logic       done_q;
  logic       bubble_q;

  // Op in D
  logic       cpu_valid_q;
  slot_t      slot_d;
  slot_t      slot_q;
  word_t      data_q;

  // Read data
  logic       rdata_load;
  word_t      rdata_q;
  logic       data_load;
  logic       gate_en;
  logic       gated_clk;

  // Map the command to its op kind
  always_comb begin
    start_kind = KIND_READ;
    unique case (cmd_i.op)
      CMD_WRITE:      start_kind = KIND_WRITE;
      CMD_READ_CLEAR: start_kind = KIND_READ_CLEAR;
      CMD_FILL:       start_kind = KIND_FILL;
      default:        start_kind = KIND_READ;
    endcase
  end

  assign start = cmd_i.valid && (cmd_i.op inside {CMD_READ, CMD_WRITE, CMD_READ_CLEAR, CMD_FILL});

  // Let the pending word in after a cycle with no acceptance
  assign enter = pending_q && !accept_i;
  assign more = left_q != count_t'(1);

  // Count the accepted cycles the pending word has waited, this one included.
  // The wait limit is taken with the command, so a later write to CPU_WAIT
  // leaves the bubbles of a running fill where they were.
  assign waited_out = wait_sum_t'(wait_q) + wait_sum_t'(1) >= wait_sum_t'(limit_q);

  // Lower ready next cycle for a bubble. With no wait the bubble falls in the
  // first cycle a word is pending, so it is decided in the cycle before.
  assign hold_o = (start && cpu_wait_i == '0)
               || (enter && more && limit_q == '0)
               || (pending_q && accept_i && waited_out);

  // Step through the words of the command
  always_comb begin
    pending_d = pending_q;
    addr_d    = addr_q;
    left_d    = left_q;
    wait_d    = wait_q;
    if (start) begin
      pending_d = 1'b1;
      addr_d    = cmd_i.addr;
      left_d    = (cmd_i.op == CMD_FILL) ? cmd_i.count : count_t'(1);
      wait_d    = '0;
    end else if (enter) begin
      pending_d = more;
      addr_d    = addr_q + word_addr_t'(1);
      left_d    = left_q - count_t'(1);
      wait_d    = '0;
    end else if (pending_q && !waited_out) begin
      wait_d = wait_q + wait_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      kind_q    <= KIND_READ;
      addr_q    <= '0;
      left_q    <= '0;
      wait_q    <= '0;
      limit_q   <= '0;
    end else begin
      pending_q <= pending_d;
      addr_q    <= addr_d;
      left_q    <= left_d;
      wait_q    <= wait_d;
      if (start) begin
        kind_q  <= start_kind;
        limit_q <= cpu_wait_i;
      end
    end
  end

  // Track busy, the done event and the bubble
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      bubble_q    <= 1'b0;
      cpu_valid_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q <= 1'b1;
      end else if (cpu_done_i.valid && cpu_done_i.last) begin
        busy_q <= 1'b0;
      end
      done_q      <= cpu_done_i.valid && cpu_done_i.last;
      bubble_q    <= hold_o;
      cpu_valid_q <= enter;
    end
  end

  // Register the entering word
  assign slot_d = '{word: addr_q, last: !more};

  tcms_pipe_reg #(
      .T(slot_t)
  ) u_slot (
      .clk_i(clk_i),
      .en_i (enter),
      .d_i  (slot_d),
      .q_o  (slot_q)
  );

  // Hold the write data and the read data on a gated clock
  assign rdata_load = cpu_done_i.valid && (cpu_done_i.kind inside {KIND_READ, KIND_READ_CLEAR});
  assign data_load = start && (cmd_i.op inside {CMD_WRITE, CMD_FILL});
  assign gate_en = data_load || rdata_load;

  tcms_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (gate_en),
      .test_en_i(test_en_i),
      .clk_o    (gated_clk)
  );

  tcms_pipe_reg #(
      .T(word_t)
  ) u_data (
      .clk_i(gated_clk),
      .en_i (data_load),
      .d_i  (cmd_i.data),
      .q_o  (data_q)
  );

  always_ff @(posedge gated_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (rdata_load) begin
      rdata_q <= cpu_done_i.rdata;
    end
  end

  // Drive the op in D
  always_comb begin
    cpu_o       = '0;
    cpu_o.valid = cpu_valid_q;
    cpu_o.kind  = kind_q;
    cpu_o.word  = slot_q.word;
    cpu_o.data  = (kind_q == KIND_READ_CLEAR || kind_q == KIND_READ) ? '0 : data_q;
    cpu_o.last  = slot_q.last;
  end

  assign bubble_o = bubble_q;
  assign busy_o   = busy_q;
  assign rdata_o  = rdata_q;
  assign done_o   = done_q;

  // Handshake checks
  `TCMS_ASSERT(StartWhenIdle_A, cmd_i.valid |-> !busy_q)
  `TCMS_ASSERT(StartKnownOp_A, cmd_i.valid |-> start)
  `TCMS_ASSERT(FillNotEmpty_A, cmd_i.valid && cmd_i.op == CMD_FILL |-> cmd_i.count != '0)
  `TCMS_ASSERT(PendingWhileBusy_A, pending_q |-> busy_q)
  `TCMS_ASSERT(EnterAfterGap_A, cpu_valid_q |-> $past(!accept_i))
  `TCMS_ASSERT(BubbleEmptiesSlot_A, bubble_q |-> !accept_i)
  `TCMS_ASSERT(DoneWhileBusy_A, cpu_done_i.valid |-> busy_q)
  `TCMS_ASSERT(LastAfterEntry_A, cpu_done_i.valid && cpu_done_i.last |-> !pending_q)
  `TCMS_ASSERT(DoneKind_A, cpu_done_i.valid |-> cpu_done_i.kind == kind_q)
  `TCMS_ASSERT_KNOWN(HoldKnown_A, hold_o)
  `TCMS_ASSERT_KNOWN(CpuValidKnown_A, cpu_o.valid)
  `TCMS_ASSERT_KNOWN(BusyKnown_A, busy_o)
  `TCMS_ASSERT_KNOWN(DoneKnown_A, done_o)
  `TCMS_COVER(Bubble_C, bubble_q)
  `TCMS_COVER(FillWord_C, cpu_valid_q && kind_q == KIND_FILL && !slot_q.last)

`ifdef TCMS_SVA_ON
  // Check that execute hands each word back in its W cycle
  localparam int unsigned DoneDelay = 4;

  logic [DoneDelay-1:0] entered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
    end else begin
      entered_q <= {entered_q[DoneDelay-2:0], cpu_valid_q};
    end
  end

  `TCMS_ASSERT(DoneInW_A, cpu_done_i.valid == entered_q[DoneDelay-1])
`endif

endmodule

// Stateful stage test plan cover points

module tcms_salu_cover_points
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    localparam int unsigned RegWidth     = 32,
    localparam int unsigned ApbAddrWidth = 12,
    localparam int unsigned Distances    = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    req_valid_i,
    input logic                    req_ready_o,
    input logic [  IndexWidth-1:0] req_index_i,
    input logic [   ProgWidth-1:0] req_prog_i,
    input logic                    rsp_valid_o,
    input logic [   PredWidth-1:0] rsp_pred_o,
    input logic                    rsp_error_o,
    input logic [ApbAddrWidth-1:0] paddr_i,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [    RegWidth-1:0] pwdata_i,
    input logic                    pready_o,
    input logic                    pslverr_o,
    input logic                    irq_o
);

  typedef logic [ApbAddrWidth-1:0] reg_addr_t;
  typedef logic [CpuWaitWidth-1:0] wait_t;

  // Register offsets of the interface
  localparam reg_addr_t RegCmd = 12'h00C;
  localparam reg_addr_t RegIntStatus = 12'h010;
  localparam reg_addr_t RegCpuWait = 12'h018;
  localparam reg_addr_t RegFillCount = 12'h020;
  localparam reg_addr_t RegRequests = 12'h040;
  localparam reg_addr_t RegBubbles = 12'h050;
  localparam reg_addr_t RegStageRegion = 12'h080;

  // Command field
  localparam int unsigned CmdOpWidth = 3;
  localparam int unsigned CmdProgLsb = 4;

  // Limits of the observed cases
  localparam wait_t CpuWaitLarge = 8'd128;
  localparam int unsigned AfterResetLimit = 3;
  localparam int unsigned SinceResetWidth = 2;

  // Decode the APB transfers as they complete
  logic                       apb_done;
  logic                       apb_write;
  reg_addr_t                  apb_word;
  logic      [CmdOpWidth-1:0] cmd_op;
  logic                       cmd_write;
  logic                       cpu_command;
  logic                       cpu_command_taken;
  logic                       apply_write;
  logic                       apply_taken;
  prog_num_t                  apply_prog;

  assign apb_done = psel_i && penable_i && pready_o;
  assign apb_write = apb_done && pwrite_i;
  assign apb_word = {paddr_i[ApbAddrWidth-1:2], 2'b00};
  assign cmd_op = pwdata_i[CmdOpWidth-1:0];
  assign cmd_write = apb_write && apb_word == RegCmd;
  assign cpu_command = cmd_write && cmd_op >= CMD_READ;
  assign cpu_command_taken = cpu_command && !pslverr_o;
  assign apply_write = cmd_write && cmd_op == CMD_APPLY;
  assign apply_taken = apply_write && !pslverr_o;
  assign apply_prog = pwdata_i[CmdProgLsb+:ProgWidth];

  // Shadow the staging region, the active regions, CPU_WAIT and FILL_COUNT
  region_t                      stage_region_q;
  region_t [      Programs-1:0] prog_region_q;
  wait_t                        cpu_wait_q;
  logic    [FillCountWidth-1:0] fill_count_q;

  // Compare the region that an APPLY names with the staged one
  region_t                      old_region;
  logic                         apply_moves;

  assign old_region = (32'(apply_prog) < Programs) ? prog_region_q[apply_prog] : '0;
  assign apply_moves = apply_taken && stage_region_q.enable &&
      (!old_region.enable || old_region.width != stage_region_q.width ||
       old_region.size_log2 != stage_region_q.size_log2 || old_region.base != stage_region_q.base);

  // Find the word of each accepted request and whether it makes an access
  logic                        accepted;
  region_t                     req_region;
  logic                        req_access;
  logic       [IndexWidth-1:0] req_entry_word;
  word_addr_t                  req_word;

  assign accepted = req_valid_i && req_ready_o;
  assign req_region = (32'(req_prog_i) < Programs) ? prog_region_q[req_prog_i] : '0;
  assign req_access = accepted && req_region.enable &&
      (IndexWidth'(req_index_i >> req_region.size_log2) == '0);
  assign req_entry_word = req_index_i >> entries_log2(req_region.width);
  assign req_word = word_addr_t'(req_region.base + req_entry_word);

  // Keep the requests of the last cycles, youngest first
  logic       [Distances-1:0] hist_access_q;
  word_addr_t [Distances-1:0] hist_word_q;

  logic       [Distances-1:0] same_word;
  for (genvar d = 0; d < Distances; d++) begin : g_same_word
    assign same_word[d] = req_access && hist_access_q[d] && hist_word_q[d] == req_word;
  end

  // Track the reset, the end of the clear and the APPLY windows
  logic                       rst_q;
  logic                       accept_q;
  logic                       ready_seen_q;
  logic [   RegionWindow-1:0] window_q;
  logic [   RegionWindow-1:0] window_stalled_q;
  logic                       stalled;
  logic [SinceResetWidth-1:0] since_reset_q;
  logic                       irq_q;

  // Mark the first reset. The shadows start unknown or random, so the reset
  // cover point waits until a reset has cleared them once.
  logic                       started_q = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b1;
    end
  end

  // Mark a cycle in which ready is low for a CPU op alone
  logic bubble;
  assign bubble  = ready_seen_q && !req_ready_o && window_q == '0;
  assign stalled = req_valid_i && !req_ready_o;

  always_ff @(posedge clk_i) begin
    rst_q    <= rst_ni;
    accept_q <= rst_ni && accepted;
    irq_q    <= rst_ni && irq_o;
    if (!rst_ni) begin
      stage_region_q   <= '0;
      prog_region_q    <= '0;
      cpu_wait_q       <= wait_t'(16);
      fill_count_q     <= '0;
      hist_access_q    <= '0;
      hist_word_q      <= '0;
      ready_seen_q     <= 1'b0;
      window_q         <= '0;
      window_stalled_q <= '0;
      since_reset_q    <= '0;
    end else begin
      if (apb_write && apb_word == RegStageRegion) begin
        stage_region_q <= region_t'(pwdata_i[$bits(region_t)-1:0]);
      end
      if (apb_write && apb_word == RegCpuWait) begin
        cpu_wait_q <= pwdata_i[CpuWaitWidth-1:0];
      end
      if (apb_write && apb_word == RegFillCount) begin
        fill_count_q <= pwdata_i[FillCountWidth-1:0];
      end
      if (apply_taken && 32'(apply_prog) < Programs) begin
        prog_region_q[apply_prog] <= stage_region_q;
      end
      hist_access_q <= {hist_access_q[Distances-2:0], req_access};
      hist_word_q   <= {hist_word_q[Distances-2:0], req_word};
      if (req_ready_o) begin
        ready_seen_q <= 1'b1;
      end
      window_q <= {window_q[RegionWindow-2:0], apply_moves};
      window_stalled_q <= {
        window_stalled_q[RegionWindow-2:0] & {(RegionWindow - 1) {stalled}}, apply_moves
      };
      if (since_reset_q != '1) begin
        since_reset_q <= since_reset_q + 1'b1;
      end
    end
  end

  // Dependences between requests on one word
  DepDistance1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_word[0]);
  DepDistance2_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_word[1]);
  DepDistance3_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_word[2]);
  DepDistance4_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) same_word[3]);
  RunOfThree_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      same_word[0] && hist_access_q[1] && hist_word_q[1] == req_word);

  // Entry widths of requests that make an access
  Width1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_access && req_region.width == WIDTH_1);
  Width8_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_access && req_region.width == WIDTH_8);
  Width16_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_access && req_region.width == WIDTH_16);
  Width32_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_access && req_region.width == WIDTH_32);
  Width64_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_access && req_region.width == WIDTH_64);
  LargestIndex_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_access && req_region.size_log2 != '0 &&
      req_index_i == IndexWidth'((64'd1 << req_region.size_log2) - 1));

  // Op kinds
  ErrorResponse_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o && rsp_error_o);
  ReadCommand_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpu_command_taken && cmd_op == CMD_READ);
  WriteCommand_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpu_command_taken && cmd_op == CMD_WRITE);
  ReadClearTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpu_command_taken && cmd_op == CMD_READ_CLEAR && accepted && accept_q);
  FillTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpu_command_taken && cmd_op == CMD_FILL && accepted && accept_q);

  // Predicate cases of responses that made an access
  PredCase0_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_error_o && rsp_pred_o == 4'b0001);
  PredCase1_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_error_o && rsp_pred_o == 4'b0010);
  PredCase2_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_error_o && rsp_pred_o == 4'b0100);
  PredCase3_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_error_o && rsp_pred_o == 4'b1000);

  // CPU access under load
  CpuBubble_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bubble && req_valid_i);
  CpuWaitZero_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpu_command_taken && cpu_wait_q == '0 && accepted);
  CpuWaitLarge_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpu_command_taken && cpu_wait_q >= CpuWaitLarge && accepted);
  CommandRefused_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cpu_command && pslverr_o);
  FillWholeArray_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      cpu_command_taken && cmd_op == CMD_FILL && fill_count_q == FillCountWidth'(Words));

  // Program changes
  RegionApplyWindow_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_stalled_q[RegionWindow-1] && stalled);
  ConditionsApplyTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apply_taken && !apply_moves && stage_region_q.enable && accepted && accept_q);
  ApplyRefused_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_write && pslverr_o);
  ApplyDisable_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apply_taken && !stage_region_q.enable && old_region.enable);

  // Counters and interrupt
  CounterClearTraffic_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_word >= RegRequests && apb_word <= RegBubbles && accept_q);
  InterruptRaised_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o && !irq_q);
  InterruptCleared_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_word == RegIntStatus && irq_o && pwdata_i != '0);

  // Resets. These are sampled in the cycle in which reset is asserted.
  ResetMidTraffic_C :
  cover property (@(posedge clk_i) started_q && !rst_ni && rst_q && accept_q);
  ApbAfterReset_C :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_done && since_reset_q < SinceResetWidth'(AfterResetLimit) && !ready_seen_q);

endmodule

// Bind through ports only
bind tcms_salu_top tcms_salu_cover_points u_salu_cover_points (.*);

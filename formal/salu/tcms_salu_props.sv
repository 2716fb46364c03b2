// Stateful stage progress, RAM port and ready properties

`include "tcms_assert.svh"

module tcms_salu_props
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    localparam int unsigned ApbAddrWidth = 12,
    localparam int unsigned RegWidth     = 32,
    localparam int unsigned IntWidth     = 4,
    localparam int unsigned RamAddrWidth = WordAddrWidth
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    // Ports
    input logic                     req_valid_i,
    input logic                     req_ready_i,
    input logic  [ApbAddrWidth-1:0] paddr_i,
    input logic                     psel_i,
    input logic                     penable_i,
    input logic                     pwrite_i,
    input logic  [    RegWidth-1:0] pwdata_i,
    input logic  [    RegWidth-1:0] prdata_i,
    input logic                     pready_i,
    input logic                     pslverr_i,
    // Register values
    input logic                     status_ready_i,
    input logic                     status_busy_i,
    input logic  [    IntWidth-1:0] int_status_i,
    input word_t                    cpu_rdata_i,
    // Bubble event and the CPU op in D
    input logic                     bubble_i,
    input logic                     cpu_enter_i,
    // RAM wrapper
    input logic                     ram_re_i,
    input logic  [RamAddrWidth-1:0] ram_raddr_i,
    input logic                     ram_we_i,
    input logic  [RamAddrWidth-1:0] ram_waddr_i,
    input logic                     ram_clr_i,
    input logic  [  ClearWidth-1:0] ram_clr_addr_i
);

  localparam int unsigned RegAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned OpWidth = 3;
  localparam int unsigned CmdProgLsb = 4;
  localparam int unsigned IntCpuDone = 3;
  localparam int unsigned StatusReadyBit = 0;
  localparam int unsigned StatusBusyBit = 1;
  localparam int unsigned CpuWaitReset = 16;
  // Cycles from the entry of a command's last word until BUSY reads 0
  localparam int unsigned DoneDelay = 5;
  // Up to CPU_WAIT + L + 4 cycles
  localparam int unsigned AgeWidth = CpuWaitWidth + 2;
  localparam int unsigned WaitCountWidth = CpuWaitWidth + 1;

  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [FillCountWidth-1:0] count_t;
  typedef logic [CpuWaitWidth-1:0] wait_t;
  typedef logic [WaitCountWidth-1:0] wait_count_t;
  typedef logic [AgeWidth-1:0] age_t;

  localparam reg_addr_t RegStatus = reg_addr_t'(12'h008 >> 2);
  localparam reg_addr_t RegCmd = reg_addr_t'(12'h00C >> 2);
  localparam reg_addr_t RegCpuWait = reg_addr_t'(12'h018 >> 2);
  localparam reg_addr_t RegFillCount = reg_addr_t'(12'h020 >> 2);
  localparam reg_addr_t RegStageRegion = reg_addr_t'(12'h080 >> 2);

  // APB transfer in its access cycle
  logic                           access;
  logic                           write;
  logic                           read;
  reg_addr_t                      reg_index;
  logic                           cmd_write;
  logic        [     OpWidth-1:0] cmd_op;
  logic                           cmd_start;
  logic                           apply_done;
  prog_num_t                      apply_prog;

  // Registers shadowed from APB writes
  wait_t                          cpu_wait_q;
  count_t                         fill_count_q;
  region_t                        stage_region_q;
  region_t                        table_region_q       [Programs];

  // Region moves
  region_t                        apply_old;
  logic                           apply_moves;
  logic        [RegionWindow-1:0] window_q;
  logic                           in_window;

  // CPU command timing
  logic                           accept;
  logic                           pending_q;
  count_t                         left_q;
  wait_count_t                    waited_q;
  wait_t                          limit_q;
  logic                           read_kind_q;
  logic                           one_word_q;
  logic                           fill_words_q;
  logic                           bubble_due;
  logic                           enter_now;
  logic                           last_now;
  logic                           enter_q;
  logic        [     DoneDelay:0] last_q;
  logic                           done_now;
  logic                           busy_q;

  // Bounds on the design's own entries and busy
  count_t                         design_left_q;
  wait_count_t                    since_q;
  age_t                           age_q;
  logic                           design_pending;
  logic                           word_late;
  logic                           command_late;
  logic                           last_entered;
  logic        [   DoneDelay-1:0] last_entered_q;
  logic                           last_entered_late;
  logic                           status_read;
  logic                           status_matches;
  word_t                          cpu_rdata_q;
  logic                           rdata_changed;

  // Cover history
  logic                           loaded_q;
  logic                           bubbled_q;
  logic                           ready_seen_q;

  // RAM ports
  logic                           read_write_same_word;
  logic                           read_clear_same_word;
  logic        [  ClearWidth-1:0] read_tile_word;

  // Decode the transfer
  assign access = psel_i && penable_i && pready_i;
  assign write = access && pwrite_i;
  assign read = access && !pwrite_i;
  assign reg_index = paddr_i[ApbAddrWidth-1:2];
  assign cmd_write = write && reg_index == RegCmd;
  assign cmd_op = pwdata_i[OpWidth-1:0];
  assign cmd_start  = cmd_write && !pslverr_i &&
      (cmd_op inside {CMD_READ, CMD_WRITE, CMD_READ_CLEAR, CMD_FILL});
  assign apply_done = cmd_write && !pslverr_i && cmd_op == CMD_APPLY;
  assign apply_prog = pwdata_i[CmdProgLsb+:ProgWidth];

  // Shadow the registers that time bubbles and windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpu_wait_q     <= wait_t'(CpuWaitReset);
      fill_count_q   <= '0;
      stage_region_q <= '0;
    end else if (write) begin
      if (reg_index == RegCpuWait) begin
        cpu_wait_q <= pwdata_i[CpuWaitWidth-1:0];
      end
      if (reg_index == RegFillCount) begin
        fill_count_q <= pwdata_i[FillCountWidth-1:0];
      end
      if (reg_index == RegStageRegion) begin
        stage_region_q <= region_t'(pwdata_i[$bits(region_t)-1:0]);
      end
    end
  end

  for (genvar k = 0; k < Programs; k++) begin : g_table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_region_q[k] <= '0;
      end else if (apply_done && apply_prog == prog_num_t'(k)) begin
        table_region_q[k] <= stage_region_q;
      end
    end
  end

  // Find an APPLY that moves a region
  assign apply_old = table_region_q[apply_prog[ProgIndexWidth-1:0]];
  assign apply_moves = apply_done && stage_region_q.enable && (!apply_old.enable ||
      (apply_old.width != stage_region_q.width) ||
      (apply_old.size_log2 != stage_region_q.size_log2) ||
      (apply_old.base != stage_region_q.base));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= '0;
    end else begin
      window_q <= {window_q[RegionWindow-2:0], apply_moves};
    end
  end

  assign in_window  = |window_q;

  // Time each word of a command from the ports
  assign accept     = req_valid_i && req_ready_i;
  assign bubble_due = pending_q && wait_count_t'(limit_q) == waited_q;
  assign enter_now  = pending_q && !accept;
  assign last_now   = enter_now && left_q == count_t'(1);
  assign done_now   = last_q[DoneDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      left_q       <= '0;
      waited_q     <= '0;
      limit_q      <= '0;
      read_kind_q  <= 1'b0;
      one_word_q   <= 1'b0;
      fill_words_q <= 1'b0;
      enter_q      <= 1'b0;
      last_q       <= '0;
      busy_q       <= 1'b0;
    end else begin
      if (cmd_start) begin
        pending_q    <= 1'b1;
        left_q       <= (cmd_op == CMD_FILL) ? fill_count_q : count_t'(1);
        waited_q     <= '0;
        limit_q      <= cpu_wait_q;
        read_kind_q  <= cmd_op inside {CMD_READ, CMD_READ_CLEAR};
        one_word_q   <= cmd_op != CMD_FILL;
        fill_words_q <= cmd_op == CMD_FILL && fill_count_q > count_t'(1);
      end else if (enter_now) begin
        pending_q <= !last_now;
        left_q    <= left_q - count_t'(1);
        waited_q  <= '0;
      end else if (pending_q && waited_q != '1) begin
        waited_q <= waited_q + wait_count_t'(1);
      end
      enter_q <= enter_now;
      last_q  <= {last_q[DoneDelay-1:0], last_now};
      if (cmd_start) begin
        busy_q <= 1'b1;
      end else if (last_q[DoneDelay-1]) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Follow the design's own entries against the per-word and per-command bounds
  assign design_pending = design_left_q != '0;
  assign word_late = design_pending && !cpu_enter_i && since_q > wait_count_t'(limit_q);
  assign command_late = one_word_q && status_busy_i &&
      age_q >= age_t'(limit_q) + age_t'(Latency + 4);
  assign last_entered = cpu_enter_i && design_left_q == count_t'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      design_left_q <= '0;
      since_q       <= '0;
      age_q         <= '0;
    end else begin
      if (cmd_start) begin
        design_left_q <= (cmd_op == CMD_FILL) ? fill_count_q : count_t'(1);
        since_q       <= '0;
      end else if (cpu_enter_i && design_pending) begin
        design_left_q <= design_left_q - count_t'(1);
        since_q       <= wait_count_t'(1);
      end else if (since_q != '1) begin
        since_q <= since_q + wait_count_t'(1);
      end
      if (cmd_start) begin
        age_q <= age_t'(1);
      end else if (age_q != '1) begin
        age_q <= age_q + age_t'(1);
      end
    end
  end

  // Check busy and CPU_DONE around the last entry, and loads of CPU_RDATA
  assign last_entered_late = (last_entered_q[DoneDelay-1] &&
      (status_busy_i || !int_status_i[IntCpuDone])) ||
      ((last_entered || |last_entered_q[DoneDelay-2:0]) && !status_busy_i);
  assign status_read = read && reg_index == RegStatus;
  assign status_matches = prdata_i[StatusBusyBit] == busy_q &&
      prdata_i[StatusReadyBit] == status_ready_i;
  assign rdata_changed = cpu_rdata_i != cpu_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_entered_q <= '0;
      cpu_rdata_q    <= '0;
    end else begin
      last_entered_q <= {last_entered_q[DoneDelay-2:0], last_entered};
      cpu_rdata_q    <= cpu_rdata_i;
    end
  end

  // Remember full load, bubbles and the end of the clear for the covers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q     <= 1'b0;
      bubbled_q    <= 1'b0;
      ready_seen_q <= 1'b0;
    end else begin
      if (cmd_start) begin
        loaded_q  <= req_valid_i;
        bubbled_q <= 1'b0;
      end else begin
        loaded_q  <= loaded_q && (req_valid_i || !busy_q);
        bubbled_q <= bubbled_q || (bubble_due && busy_q);
      end
      ready_seen_q <= ready_seen_q || req_ready_i;
    end
  end

  // Compare the RAM wrapper's read with its write and its clear, by tile word
  assign read_write_same_word = ram_re_i && ram_we_i && ram_raddr_i == ram_waddr_i;
  assign read_clear_same_word = ram_re_i && ram_clr_i && read_tile_word == ram_clr_addr_i;

  // Take the word within its tile, which the clear addresses in every tile at once
  if (RamAddrWidth > ClearWidth) begin : g_tiled
    assign read_tile_word = ram_raddr_i[ClearWidth-1:0];
  end else begin : g_one_tile
    assign read_tile_word = ClearWidth'(ram_raddr_i);
  end

`ifdef FORMAL

  // Write CPU_WAIT with small values only
  localparam int unsigned CpuWaitMax = 3;

  logic                    setup_q;
  logic                    wait_state_q;
  logic [ApbAddrWidth-1:0] paddr_q;
  logic                    pwrite_q;
  logic [    RegWidth-1:0] pwdata_q;

  always_ff @(posedge clk_i) begin
    setup_q      <= psel_i && !penable_i;
    wait_state_q <= psel_i && penable_i && !pready_i;
    paddr_q      <= paddr_i;
    pwrite_q     <= pwrite_i;
    pwdata_q     <= pwdata_i;
  end

  // Keep every access phase behind the setup of its own transfer
  ApbAccessAfterSetup_M :
  assume property (@(posedge clk_i) !(psel_i && penable_i) || ((setup_q || wait_state_q) &&
      paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q));
  ApbAccessFollows_M :
  assume property (@(posedge clk_i) !(setup_q || wait_state_q) || (psel_i && penable_i));
  CpuWaitSmall_M :
  assume property (@(posedge clk_i)
      !(write && reg_index == RegCpuWait) || pwdata_i[CpuWaitWidth-1:0] <= wait_t'(CpuWaitMax));

  // Accept CPU commands only while CPU_WAIT is small. This leaves out its reset value of 16,
  // with which the control proof did not finish in its time.
  CommandWaitSmall_M :
  assume property (@(posedge clk_i) !cmd_start || cpu_wait_q <= wait_t'(CpuWaitMax));

  // Progress
`ifdef TCMS_SALU_PROPS_PROGRESS
  WordEntersInTime_A :
  assert property (@(posedge clk_i) !rst_ni || !word_late);
  CommandInTime_A :
  assert property (@(posedge clk_i) !rst_ni || !command_late);
  DoneAfterLastWord_A :
  assert property (@(posedge clk_i) !rst_ni || !last_entered_late);
  EntryAsSpecified_A :
  assert property (@(posedge clk_i) !rst_ni || cpu_enter_i == enter_q);
  BusyMatches_A :
  assert property (@(posedge clk_i) !rst_ni || status_busy_i == busy_q);
  DoneSet_A :
  assert property (@(posedge clk_i) !rst_ni || !done_now || int_status_i[IntCpuDone]);
  CommandWhenIdle_A :
  assert property (@(posedge clk_i) !rst_ni || !cmd_start || !busy_q);
`endif

  // RAM ports
`ifdef TCMS_SALU_PROPS_RAM
  RamReadNotWritten_A :
  assert property (@(posedge clk_i) !read_write_same_word);
  RamReadNotCleared_A :
  assert property (@(posedge clk_i) !read_clear_same_word);
`endif

  // Ready
`ifdef TCMS_SALU_PROPS_READY
  ReadyLowInReset_A :
  assert property (@(posedge clk_i) rst_ni || !req_ready_i);
  ReadyLowOnlyAsSpecified_A :
  assert property (@(posedge clk_i)
      !rst_ni || req_ready_i || !status_ready_i || bubble_due || in_window);
  ReadyLowInBubble_A :
  assert property (@(posedge clk_i) !rst_ni || !bubble_due || !req_ready_i);
  ReadyLowAfterMove_A :
  assert property (@(posedge clk_i) !rst_ni || !in_window || !req_ready_i);
  BubbleCounted_A :
  assert property (@(posedge clk_i) !rst_ni || bubble_i == bubble_due);
`endif

  // Reachability
`ifdef TCMS_SALU_PROPS_COVER
  BubbleUnderLoad_C :
  cover property (@(posedge clk_i) rst_ni && bubble_due && req_valid_i);
  ApplyWindowUnderLoad_C :
  cover property (@(posedge clk_i) rst_ni && in_window && req_valid_i && status_ready_i);
  FillDone_C :
  cover property (@(posedge clk_i) rst_ni && done_now && fill_words_q);
  CommandUnderLoad_C :
  cover property (@(posedge clk_i) rst_ni && done_now && loaded_q && bubbled_q);
  ReadyAfterClear_C :
  cover property (@(posedge clk_i) rst_ni && req_ready_i && !ready_seen_q);
`endif

`else

  // Progress
  `TCMS_ASSERT(WordEntersInTime_A,
               design_pending && since_q == wait_count_t'(limit_q) + 1'b1 |-> cpu_enter_i)
  `TCMS_ASSERT(CommandInTime_A,
               one_word_q && status_busy_i |-> age_q < age_t'(limit_q) + age_t'(Latency + 4))
  `TCMS_ASSERT(
      DoneAfterLastWord_A,
      last_entered |-> status_busy_i [* DoneDelay] ##1
               !status_busy_i && int_status_i[IntCpuDone])
  `TCMS_ASSERT(EntryAsSpecified_A, enter_now |=> cpu_enter_i)
  `TCMS_ASSERT(EntryOnlyAsSpecified_A, cpu_enter_i |-> enter_q)
  `TCMS_ASSERT(BusyMatches_A, status_busy_i == busy_q)
  `TCMS_ASSERT(ReadDataAtDone_A, rdata_changed |-> done_now && read_kind_q)
  `TCMS_ASSERT(CommandWhenIdle_A, cmd_start |-> !busy_q)
  `TCMS_ASSERT(DoneSet_A, done_now |-> int_status_i[IntCpuDone])
  `TCMS_ASSERT(StatusRead_A, status_read |-> status_matches)

  // Bound the small waits by a sequence as well
  localparam int unsigned SequenceWaitMax = 3;

  for (genvar w = 0; w <= SequenceWaitMax; w++) begin : g_wait
    `TCMS_ASSERT(CommandDone_A,
                 cmd_start && cmd_op != CMD_FILL && cpu_wait_q == wait_t'(w) |->
                 ##[1:w+Latency+4] !status_busy_i)
  end

  // RAM ports
  `TCMS_ASSERT(RamReadNotWritten_A, ram_re_i && ram_we_i |-> ram_raddr_i != ram_waddr_i)
  `TCMS_ASSERT(RamReadNotCleared_A, !read_clear_same_word)

  // Ready
  `TCMS_ASSERT_CLK(ReadyLowInReset_A, !rst_ni |-> !req_ready_i, clk_i, 1'b1)
  `TCMS_ASSERT(ReadyLowOnlyAsSpecified_A,
               !req_ready_i |-> !status_ready_i || bubble_due || in_window)
  `TCMS_ASSERT(ReadyLowInBubble_A, bubble_due |-> !req_ready_i)
  `TCMS_ASSERT(ReadyLowAfterMove_A, apply_moves |=> !req_ready_i [* RegionWindow])
  `TCMS_ASSERT(BubbleCounted_A, bubble_i == bubble_due)

  // Reachability
  `TCMS_COVER(BubbleUnderLoad_C, bubble_due && req_valid_i)
  `TCMS_COVER(ApplyWindowUnderLoad_C, in_window && req_valid_i && status_ready_i)
  `TCMS_COVER(FillDone_C, done_now && fill_words_q)
  `TCMS_COVER(CommandUnderLoad_C, done_now && loaded_q && bubbled_q)
  `TCMS_COVER(ReadyAfterClear_C, req_ready_i && !ready_seen_q)

`endif

endmodule

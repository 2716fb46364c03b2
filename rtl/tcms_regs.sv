// Register block

`include "tcms_assert.svh"

module tcms_regs
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
#(
    localparam int unsigned RegWidth   = 32,
    localparam int unsigned StrbWidth  = RegWidth / 8,
    localparam int unsigned ProtWidth  = 3,
    localparam int unsigned EventWidth = SlotWidth + 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic       [ApbAddrWidth-1:0] paddr_i,
    input  logic                          psel_i,
    input  logic                          penable_i,
    input  logic                          pwrite_i,
    input  logic       [    RegWidth-1:0] pwdata_i,
    input  logic       [   StrbWidth-1:0] pstrb_i,
    input  logic       [   ProtWidth-1:0] pprot_i,
    output logic       [    RegWidth-1:0] prdata_o,
    output logic                          pready_o,
    output logic                          pslverr_o,
    output logic                          enable_o,
    output logic                          timer_en_o,
    output logic                          tick_en_o,
    output logic       [    RegWidth-1:0] period_o,
    output logic                          swap_cmd_o,
    output logic       [AxiAddrWidth-1:0] base_o,
    output epoch_cfg_t                    epoch_cfg_o,
    output logic                          cfg_load_o,
    input  logic                          marker_take_i,
    input  logic                          clearing_i,
    input  logic                          swap_busy_i,
    input  logic                          draining_i,
    input  logic                          held_i,
    input  logic                          image_bad_i,
    input  logic                          idle_i,
    input  logic                          active_copy_i,
    input  epoch_t                        epoch_i,
    input  logic                          drain_done_i,
    input  logic                          err_event_i,
    input  logic       [AxiAddrWidth-1:0] err_addr_i,
    input  logic       [  EventWidth-1:0] accepted_i,
    input  logic                          stall_i,
    input  logic       [  EventWidth-1:0] folds_i,
    input  logic                          held_event_i,
    input  logic       [  EventWidth-1:0] report_event_i,
    input  logic       [  EventWidth-1:0] evict_event_i,
    input  logic                          swap_event_i,
    output logic                          irq_o
);

  localparam int unsigned RegAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned KeyWords = 4;
  localparam int unsigned SeedWords = 4;
  localparam int unsigned BaseAlignBits = 12;
  localparam int unsigned IntWidth = 5;
  localparam int unsigned NumCounters = 7;

  typedef logic [RegWidth-1:0] reg_t;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [IntWidth-1:0] int_t;

  // Register offsets
  localparam reg_addr_t RegId = reg_addr_t'(12'h000 >> 2);
  localparam reg_addr_t RegBuild = reg_addr_t'(12'h004 >> 2);
  localparam reg_addr_t RegCtrl = reg_addr_t'(12'h008 >> 2);
  localparam reg_addr_t RegCmd = reg_addr_t'(12'h00C >> 2);
  localparam reg_addr_t RegStatus = reg_addr_t'(12'h010 >> 2);
  localparam reg_addr_t RegIntStatus = reg_addr_t'(12'h014 >> 2);
  localparam reg_addr_t RegIntEnable = reg_addr_t'(12'h018 >> 2);
  localparam reg_addr_t RegEpoch = reg_addr_t'(12'h01C >> 2);
  localparam reg_addr_t RegPeriod = reg_addr_t'(12'h020 >> 2);
  localparam reg_addr_t RegThreshold = reg_addr_t'(12'h024 >> 2);
  localparam reg_addr_t RegMode = reg_addr_t'(12'h028 >> 2);
  localparam reg_addr_t RegKeyMask0 = reg_addr_t'(12'h030 >> 2);
  localparam reg_addr_t RegKeyMask1 = reg_addr_t'(12'h034 >> 2);
  localparam reg_addr_t RegKeyMask2 = reg_addr_t'(12'h038 >> 2);
  localparam reg_addr_t RegKeyMask3 = reg_addr_t'(12'h03C >> 2);
  localparam reg_addr_t RegSeed0 = reg_addr_t'(12'h040 >> 2);
  localparam reg_addr_t RegSeed1 = reg_addr_t'(12'h044 >> 2);
  localparam reg_addr_t RegSeed2 = reg_addr_t'(12'h048 >> 2);
  localparam reg_addr_t RegSeed3 = reg_addr_t'(12'h04C >> 2);
  localparam reg_addr_t RegDrainBaseLo = reg_addr_t'(12'h050 >> 2);
  localparam reg_addr_t RegDrainBaseHi = reg_addr_t'(12'h054 >> 2);
  localparam reg_addr_t RegDrainErrAddrLo = reg_addr_t'(12'h058 >> 2);
  localparam reg_addr_t RegDrainErrAddrHi = reg_addr_t'(12'h05C >> 2);
  localparam reg_addr_t RegLastEpoch = reg_addr_t'(12'h060 >> 2);
  localparam reg_addr_t RegUpdates = reg_addr_t'(12'h080 >> 2);
  localparam reg_addr_t RegStallCycles = reg_addr_t'(12'h084 >> 2);
  localparam reg_addr_t RegFolds = reg_addr_t'(12'h088 >> 2);
  localparam reg_addr_t RegHeldSwaps = reg_addr_t'(12'h08C >> 2);
  localparam reg_addr_t RegReports = reg_addr_t'(12'h090 >> 2);
  localparam reg_addr_t RegFilterEvictions = reg_addr_t'(12'h094 >> 2);
  localparam reg_addr_t RegDrainErrors = reg_addr_t'(12'h098 >> 2);

  // Fixed values
  localparam reg_t IdValue = 32'h5443_4D53;
  localparam int unsigned Version = 1;
  localparam reg_t BuildValue = reg_t'((Version << 16) | (IndexWidth << 8) | (NumRows << 4) | NumLanes);
  localparam epoch_cfg_t ResetCfg = '{key_mask: '1, byte_mode: 1'b0, seed: '0, threshold: '0};

  // Field positions
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CtrlTimerEn = 1;
  localparam int unsigned CtrlTickEn = 2;
  localparam int unsigned CmdSwap = 0;
  localparam int unsigned CmdApply = 1;
  localparam int unsigned IntDrainDone = 0;
  localparam int unsigned IntDrainErr = 1;
  localparam int unsigned IntFilterEvict = 2;
  localparam int unsigned IntSwapHeld = 3;
  localparam int unsigned IntSwap = 4;

  // Counter order
  localparam int unsigned CountUpdates = 0;
  localparam int unsigned CountStalls = 1;
  localparam int unsigned CountFolds = 2;
  localparam int unsigned CountHeld = 3;
  localparam int unsigned CountReports = 4;
  localparam int unsigned CountEvictions = 5;
  localparam int unsigned CountErrors = 6;
  localparam reg_addr_t CounterAddr[NumCounters] = '{
      RegUpdates,
      RegStallCycles,
      RegFolds,
      RegHeldSwaps,
      RegReports,
      RegFilterEvictions,
      RegDrainErrors
  };

  reg_addr_t                             index;
  logic                                  access;
  logic                                  write;
  logic                                  read;
  logic                                  mapped;
  reg_t                                  read_data;
  logic                                  pready_q;

  // Register state
  logic                                  enable_q;
  logic                                  timer_en_q;
  logic                                  tick_en_q;
  reg_t                                  period_q;
  reg_t                                  period_clamped;
  int_t                                  int_status_q;
  int_t                                  int_status_d;
  int_t                                  int_enable_q;
  int_t                                  int_events;
  int_t                                  int_clear;
  reg_t                                  threshold_q;
  logic                                  byte_mode_q;
  reg_t                                  key_mask_q      [   KeyWords];
  reg_t                                  seed_q          [  SeedWords];
  logic       [RegWidth-1:BaseAlignBits] base_lo_q;
  reg_t                                  base_hi_q;
  logic       [        AxiAddrWidth-1:0] err_addr_q;
  epoch_t                                last_epoch_q;
  logic                                  image_bad_q;
  reg_t                                  count_q         [NumCounters];
  reg_t                                  count_inc       [NumCounters];

  // Epoch configuration
  epoch_cfg_t                            pending_cfg;
  epoch_cfg_t                            staged_q;
  logic                                  apply_pending_q;
  logic                                  counted_q;
  logic                                  apply_write;
  logic                                  apply_now;
  logic                                  apply_at_marker;
  logic                                  cfg_load_q;
  logic                                  swap_cmd_q;

  // Decode the transfer
  assign index  = paddr_i[ApbAddrWidth-1:2];
  assign access = psel_i && penable_i && pready_q;
  assign write  = access && pwrite_i;
  assign read   = access && !pwrite_i;

  // Read mux and address map
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (index)
      RegId:              read_data = IdValue;
      RegBuild:           read_data = BuildValue;
      RegCtrl:            read_data = reg_t'({tick_en_q, timer_en_q, enable_q});
      RegCmd:             read_data = '0;
      RegStatus: begin
        read_data = reg_t'({
          active_copy_i,
          idle_i,
          image_bad_q,
          apply_pending_q,
          held_i,
          draining_i,
          swap_busy_i,
          clearing_i
        });
      end
      RegIntStatus:       read_data = reg_t'(int_status_q);
      RegIntEnable:       read_data = reg_t'(int_enable_q);
      RegEpoch:           read_data = reg_t'(epoch_i);
      RegPeriod:          read_data = period_q;
      RegThreshold:       read_data = threshold_q;
      RegMode:            read_data = reg_t'(byte_mode_q);
      RegKeyMask0:        read_data = key_mask_q[0];
      RegKeyMask1:        read_data = key_mask_q[1];
      RegKeyMask2:        read_data = key_mask_q[2];
      RegKeyMask3:        read_data = key_mask_q[3];
      RegSeed0:           read_data = seed_q[0];
      RegSeed1:           read_data = seed_q[1];
      RegSeed2:           read_data = seed_q[2];
      RegSeed3:           read_data = seed_q[3];
      RegDrainBaseLo:     read_data = {base_lo_q, BaseAlignBits'(0)};
      RegDrainBaseHi:     read_data = base_hi_q;
      RegDrainErrAddrLo:  read_data = err_addr_q[RegWidth-1:0];
      RegDrainErrAddrHi:  read_data = err_addr_q[AxiAddrWidth-1:RegWidth];
      RegLastEpoch:       read_data = reg_t'(last_epoch_q);
      RegUpdates:         read_data = count_q[CountUpdates];
      RegStallCycles:     read_data = count_q[CountStalls];
      RegFolds:           read_data = count_q[CountFolds];
      RegHeldSwaps:       read_data = count_q[CountHeld];
      RegReports:         read_data = count_q[CountReports];
      RegFilterEvictions: read_data = count_q[CountEvictions];
      RegDrainErrors:     read_data = count_q[CountErrors];
      default:            mapped = 1'b0;
    endcase
  end

  // Complete every transfer at once, with an error outside the map
  assign pready_o  = pready_q;
  assign pslverr_o = access && !mapped;
  assign prdata_o  = (read && mapped) ? read_data : '0;

  // Clamp the period as it is written
  always_comb begin
    period_clamped = pwdata_i;
    if (pwdata_i < reg_t'(MinPeriod)) begin
      period_clamped = reg_t'(MinPeriod);
    end else if (pwdata_i > reg_t'(MaxPeriod)) begin
      period_clamped = reg_t'(MaxPeriod);
    end
  end

  // Interrupt status: an event in the cycle of its clear keeps the bit set
  always_comb begin
    int_events                 = '0;
    int_events[IntDrainDone]   = drain_done_i;
    int_events[IntDrainErr]    = err_event_i;
    int_events[IntFilterEvict] = evict_event_i != '0;
    int_events[IntSwapHeld]    = held_event_i;
    int_events[IntSwap]        = swap_event_i;
    int_clear                  = (write && index == RegIntStatus) ? pwdata_i[IntWidth-1:0] : '0;
    int_status_d               = (int_status_q & ~int_clear) | int_events;
  end

  // Counter increments
  always_comb begin
    count_inc[CountUpdates]   = reg_t'(accepted_i);
    count_inc[CountStalls]    = reg_t'(stall_i);
    count_inc[CountFolds]     = reg_t'(folds_i);
    count_inc[CountHeld]      = reg_t'(held_event_i);
    count_inc[CountReports]   = reg_t'(report_event_i);
    count_inc[CountEvictions] = reg_t'(evict_event_i);
    count_inc[CountErrors]    = reg_t'(err_event_i);
  end

  // Counters clear on any write, which wins over an increment
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (write && index == CounterAddr[i]) begin
        count_q[i] <= '0;
      end else begin
        count_q[i] <= count_q[i] + count_inc[i];
      end
    end
  end

  // Control and configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q     <= 1'b0;
      enable_q     <= 1'b0;
      timer_en_q   <= 1'b0;
      tick_en_q    <= 1'b0;
      period_q     <= reg_t'(MinPeriod);
      int_status_q <= '0;
      int_enable_q <= '0;
      threshold_q  <= '0;
      byte_mode_q  <= 1'b0;
      key_mask_q   <= '{default: '1};
      seed_q       <= '{default: '0};
      base_lo_q    <= '0;
      base_hi_q    <= '0;
      swap_cmd_q   <= 1'b0;
    end else begin
      pready_q     <= 1'b1;
      int_status_q <= int_status_d;
      swap_cmd_q   <= write && index == RegCmd && pwdata_i[CmdSwap];
      if (write) begin
        unique case (index)
          RegCtrl: begin
            enable_q   <= pwdata_i[CtrlEnable];
            timer_en_q <= pwdata_i[CtrlTimerEn];
            tick_en_q  <= pwdata_i[CtrlTickEn];
          end
          RegIntEnable:   int_enable_q <= pwdata_i[IntWidth-1:0];
          RegPeriod:      period_q <= period_clamped;
          RegThreshold:   threshold_q <= pwdata_i;
          RegMode:        byte_mode_q <= pwdata_i[0];
          RegKeyMask0:    key_mask_q[0] <= pwdata_i;
          RegKeyMask1:    key_mask_q[1] <= pwdata_i;
          RegKeyMask2:    key_mask_q[2] <= pwdata_i;
          RegKeyMask3:    key_mask_q[3] <= pwdata_i;
          RegSeed0:       seed_q[0] <= pwdata_i;
          RegSeed1:       seed_q[1] <= pwdata_i;
          RegSeed2:       seed_q[2] <= pwdata_i;
          RegSeed3:       seed_q[3] <= pwdata_i;
          RegDrainBaseLo: base_lo_q <= pwdata_i[RegWidth-1:BaseAlignBits];
          RegDrainBaseHi: base_hi_q <= pwdata_i;
          default:        ;
        endcase
      end
    end
  end

  // Drain results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_addr_q   <= '0;
      last_epoch_q <= '0;
      image_bad_q  <= 1'b0;
    end else begin
      if (err_event_i && !int_status_q[IntDrainErr]) begin
        err_addr_q <= err_addr_i;
      end
      if (drain_done_i) begin
        last_epoch_q <= epoch_i - 1'b1;
        image_bad_q  <= image_bad_i;
      end
    end
  end

  // Gather the pending set
  always_comb begin
    pending_cfg           = '0;
    pending_cfg.key_mask  = key_t'({key_mask_q[3], key_mask_q[2], key_mask_q[1], key_mask_q[0]});
    pending_cfg.byte_mode = byte_mode_q;
    pending_cfg.threshold = counter_t'(threshold_q);
    for (int r = 0; r < NumRows; r++) begin
      pending_cfg.seed[r] = seed_q[r];
    end
  end

  // Stage the pending set at a marker, or at once while nothing has been counted
  assign apply_write     = write && index == RegCmd && pwdata_i[CmdApply];
  assign apply_now       = apply_write && !enable_q && idle_i && !counted_q && !marker_take_i;
  assign apply_at_marker = marker_take_i && apply_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q        <= ResetCfg;
      apply_pending_q <= 1'b0;
      counted_q       <= 1'b0;
      cfg_load_q      <= 1'b0;
    end else begin
      cfg_load_q <= apply_now;
      if (apply_now || apply_at_marker) begin
        staged_q <= pending_cfg;
      end
      if (apply_write && !apply_now) begin
        apply_pending_q <= 1'b1;
      end else if (apply_now || apply_at_marker) begin
        apply_pending_q <= 1'b0;
      end

      // Track updates counted in the active copy
      if (accepted_i != '0) begin
        counted_q <= 1'b1;
      end else if (marker_take_i) begin
        counted_q <= 1'b0;
      end
    end
  end

  // Outputs
  assign enable_o    = enable_q;
  assign timer_en_o  = timer_en_q;
  assign tick_en_o   = tick_en_q;
  assign period_o    = period_q;
  assign swap_cmd_o  = swap_cmd_q;
  assign base_o      = {base_hi_q, base_lo_q, BaseAlignBits'(0)};
  assign epoch_cfg_o = staged_q;
  assign cfg_load_o  = cfg_load_q;
  assign irq_o       = |(int_status_q & int_enable_q);

  // Leave the ignored bus fields and the key and seed words beyond this build unused
  logic unused_bits;
  assign unused_bits = ^{pstrb_i, pprot_i, key_mask_q[0], key_mask_q[1], key_mask_q[2],
                         key_mask_q[3], seed_q[0], seed_q[1], seed_q[2], seed_q[3]};

  // Bus and state checks
  `TCMS_ASSERT_KNOWN(SelKnown_A, psel_i)
  `TCMS_ASSERT(ReadyOutOfReset_A, $past(rst_ni) |-> pready_o)
  `TCMS_ASSUME(EnableAfterSetup_M, psel_i && !penable_i |=> psel_i && penable_i)
  `TCMS_ASSUME(SetupStable_M, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i)
                              && $stable(pwdata_i))
  `TCMS_ASSERT(AccessKnown_A, access |-> !$isunknown({paddr_i, pwrite_i}))
  `TCMS_ASSERT(ErrorOnlyInAccess_A, pslverr_o |-> psel_i && penable_i)
  `TCMS_ASSERT(PeriodInRange_A, period_q >= reg_t'(MinPeriod) && period_q <= reg_t'(MaxPeriod))
  `TCMS_ASSERT(LoadOnlyIdle_A, cfg_load_o |-> $past(idle_i && !enable_q))
  `TCMS_ASSERT(PendingOrLoad_A, apply_write |=> apply_pending_q || cfg_load_q)

endmodule

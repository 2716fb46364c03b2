// Stage register block

`include "tcms_assert.svh"

module tcms_salu_regs
  import tcms_salu_cfg_pkg::*;
  import tcms_salu_pkg::*;
#(
    localparam int unsigned ApbAddrWidth = 12,
    localparam int unsigned RegWidth     = 32,
    localparam int unsigned StrbWidth    = RegWidth / 8,
    localparam int unsigned ProtWidth    = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         test_en_i,
    // APB4 slave
    input  logic      [ApbAddrWidth-1:0] paddr_i,
    input  logic                         psel_i,
    input  logic                         penable_i,
    input  logic                         pwrite_i,
    input  logic      [    RegWidth-1:0] pwdata_i,
    input  logic      [   StrbWidth-1:0] pstrb_i,
    input  logic      [   ProtWidth-1:0] pprot_i,
    output logic      [    RegWidth-1:0] prdata_o,
    output logic                         pready_o,
    output logic                         pslverr_o,
    output logic                         irq_o,
    // Programs
    output prog_t                        stage_o,
    output logic                         apply_o,
    output prog_num_t                    apply_prog_o,
    input  logic                         apply_ok_i,
    input  prog_t                        table_i     [Programs],
    // CPU access
    output cpu_cmd_t                     cmd_o,
    output logic      [CpuWaitWidth-1:0] cpu_wait_o,
    input  logic                         ready_i,
    input  logic                         busy_i,
    input  word_t                        rdata_i,
    input  logic                         done_i,
    // Events
    input  logic                         request_i,
    input  logic                         ram_read_i,
    input  logic                         ram_write_i,
    input  logic                         error_i,
    input  logic                         bubble_i
);

  localparam int unsigned RegAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned BlockWidth = ApbAddrWidth - 6;
  localparam int unsigned FieldWidth = 4;
  localparam int unsigned IntWidth = 4;
  localparam int unsigned NumCounters = 5;
  localparam int unsigned OpWidth = 3;
  localparam int unsigned CountSumWidth = CpuAddrWidth + 1;

  typedef logic [RegWidth-1:0] reg_t;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [FieldWidth-1:0] field_t;
  typedef logic [IntWidth-1:0] int_t;
  typedef logic [CountSumWidth-1:0] count_sum_t;
  typedef logic [CpuAddrWidth-1:0] cpu_addr_t;
  typedef logic [FillCountWidth-1:0] fill_count_t;
  typedef logic [CpuWaitWidth-1:0] cpu_wait_t;
  typedef logic [CounterWidth-1:0] counter_t;

  // Register offsets
  localparam reg_addr_t RegId = reg_addr_t'(12'h000 >> 2);
  localparam reg_addr_t RegParams = reg_addr_t'(12'h004 >> 2);
  localparam reg_addr_t RegStatus = reg_addr_t'(12'h008 >> 2);
  localparam reg_addr_t RegCmd = reg_addr_t'(12'h00C >> 2);
  localparam reg_addr_t RegIntStatus = reg_addr_t'(12'h010 >> 2);
  localparam reg_addr_t RegIntEnable = reg_addr_t'(12'h014 >> 2);
  localparam reg_addr_t RegCpuWait = reg_addr_t'(12'h018 >> 2);
  localparam reg_addr_t RegCpuAddr = reg_addr_t'(12'h01C >> 2);
  localparam reg_addr_t RegFillCount = reg_addr_t'(12'h020 >> 2);
  localparam reg_addr_t RegCpuWdataLo = reg_addr_t'(12'h024 >> 2);
  localparam reg_addr_t RegCpuWdataHi = reg_addr_t'(12'h028 >> 2);
  localparam reg_addr_t RegCpuRdataLo = reg_addr_t'(12'h02C >> 2);
  localparam reg_addr_t RegCpuRdataHi = reg_addr_t'(12'h030 >> 2);
  localparam reg_addr_t RegRequests = reg_addr_t'(12'h040 >> 2);
  localparam reg_addr_t RegRamReads = reg_addr_t'(12'h044 >> 2);
  localparam reg_addr_t RegRamWrites = reg_addr_t'(12'h048 >> 2);
  localparam reg_addr_t RegErrors = reg_addr_t'(12'h04C >> 2);
  localparam reg_addr_t RegBubbles = reg_addr_t'(12'h050 >> 2);

  // Program blocks of 0x40 bytes: staging at 0x080, active program n at 0x100 + 0x40 * n
  localparam block_t StageBlock = block_t'(12'h080 >> 6);
  localparam block_t ProgBlock = block_t'(12'h100 >> 6);

  // Registers within a program block
  localparam field_t FieldRegion = 4'd0;
  localparam field_t FieldCond = 4'd1;
  localparam field_t FieldAluLo1 = 4'd2;
  localparam field_t FieldAluLo2 = 4'd3;
  localparam field_t FieldAluHi1 = 4'd4;
  localparam field_t FieldAluHi2 = 4'd5;
  localparam field_t FieldOut = 4'd6;
  localparam field_t FieldK0 = 4'd7;
  localparam field_t FieldK1 = 4'd8;

  // Fixed values
  localparam reg_t IdValue = 32'h5341_4C55;
  localparam reg_t ParamsValue = reg_t'((Programs << 24) | (Latency << 16) | (IndexWidth << 8) |
                                        $clog2(
      Words
  ));
  localparam cpu_wait_t CpuWaitReset = cpu_wait_t'(16);
  localparam count_sum_t WordCount = count_sum_t'(Words);

  // Field positions
  localparam int unsigned IntReqError = 0;
  localparam int unsigned IntApplyRefused = 1;
  localparam int unsigned IntCmdRefused = 2;
  localparam int unsigned IntCpuDone = 3;
  localparam int unsigned CondHiLsb = 16;
  localparam int unsigned CmdProgLsb = 4;

  // Counter order
  localparam int unsigned CountRequests = 0;
  localparam int unsigned CountRamReads = 1;
  localparam int unsigned CountRamWrites = 2;
  localparam int unsigned CountErrors = 3;
  localparam int unsigned CountBubbles = 4;
  localparam reg_addr_t CounterAddr[NumCounters] = '{
      RegRequests,
      RegRamReads,
      RegRamWrites,
      RegErrors,
      RegBubbles
  };

  // One register of a program block, in the register layout
  function automatic reg_t prog_field(prog_t prog, field_t field);
    unique case (field)
      FieldRegion: return reg_t'(prog.region);
      FieldCond:   return reg_t'({prog.cond1, (CondHiLsb - $bits(cond_t))'(0), prog.cond0});
      FieldAluLo1: return reg_t'(prog.lo1);
      FieldAluLo2: return reg_t'(prog.lo2);
      FieldAluHi1: return reg_t'(prog.hi1);
      FieldAluHi2: return reg_t'(prog.hi2);
      FieldOut:    return reg_t'(prog.out);
      FieldK0:     return reg_t'(prog.k0);
      FieldK1:     return reg_t'(prog.k1);
      default:     return '0;
    endcase
  endfunction

  // Transfer
  reg_addr_t                     index;
  block_t                        block;
  field_t                        field;
  logic                          field_mapped;
  logic                          access;
  logic                          write;
  logic                          read;
  logic                          mapped;
  reg_t                          read_data;
  logic                          pready_q;

  // Program blocks
  logic                          stage_write;
  block_t                        prog_offset;
  logic                          prog_mapped;
  prog_t                         prog_read;

  // Configuration on a clock that runs only for its own writes
  logic                          config_write;
  logic                          config_clk;
  prog_t                         stage_q;
  int_t                          int_enable_q;
  cpu_wait_t                     cpu_wait_q;
  cpu_addr_t                     cpu_addr_q;
  fill_count_t                   fill_count_q;
  half_t                         wdata_lo_q;
  half_t                         wdata_hi_q;

  // Commands
  logic                          cmd_write;
  logic        [    OpWidth-1:0] cmd_op;
  logic                          cmd_cpu;
  logic                          cmd_reserved;
  logic                          addr_ok;
  logic                          fill_ok;
  logic                          cpu_ok;
  logic                          cmd_refused;
  logic                          apply_refused;

  // Interrupts and counters
  int_t                          int_status_q;
  int_t                          int_status_d;
  int_t                          int_visible;
  int_t                          int_events;
  int_t                          int_clear;
  logic        [NumCounters-1:0] count_event;
  logic        [NumCounters-1:0] count_clear;
  logic                          count_en;
  logic                          count_clk;
  counter_t                      count_q       [NumCounters];

  // Decode the transfer
  assign index = paddr_i[ApbAddrWidth-1:2];
  assign block = paddr_i[ApbAddrWidth-1:6];
  assign field = paddr_i[5:2];
  assign access = psel_i && penable_i && pready_q;
  assign write = access && pwrite_i;
  assign read = access && !pwrite_i;

  assign field_mapped = field <= FieldK1;
  assign prog_offset = block - ProgBlock;
  assign prog_mapped = (block >= ProgBlock) && (prog_offset < block_t'(Programs)) && field_mapped;
  assign prog_read = table_i[prog_offset[ProgIndexWidth-1:0]];
  assign stage_write = write && (block == StageBlock) && field_mapped;

  // Read mux and address map
  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (index)
      RegId:         read_data = IdValue;
      RegParams:     read_data = ParamsValue;
      RegStatus:     read_data = reg_t'({busy_i, ready_i});
      RegCmd:        read_data = '0;
      RegIntStatus:  read_data = reg_t'(int_visible);
      RegIntEnable:  read_data = reg_t'(int_enable_q);
      RegCpuWait:    read_data = reg_t'(cpu_wait_q);
      RegCpuAddr:    read_data = reg_t'(cpu_addr_q);
      RegFillCount:  read_data = reg_t'(fill_count_q);
      RegCpuWdataLo: read_data = wdata_lo_q;
      RegCpuWdataHi: read_data = wdata_hi_q;
      RegCpuRdataLo: read_data = rdata_i[HalfWidth-1:0];
      RegCpuRdataHi: read_data = rdata_i[WordWidth-1:HalfWidth];
      RegRequests:   read_data = reg_t'(count_q[CountRequests]);
      RegRamReads:   read_data = reg_t'(count_q[CountRamReads]);
      RegRamWrites:  read_data = reg_t'(count_q[CountRamWrites]);
      RegErrors:     read_data = reg_t'(count_q[CountErrors]);
      RegBubbles:    read_data = reg_t'(count_q[CountBubbles]);
      default: begin
        if (block == StageBlock && field_mapped) begin
          read_data = prog_field(stage_q, field);
        end else if (prog_mapped) begin
          read_data = prog_field(prog_read, field);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Complete every transfer at once
  assign pready_o  = pready_q;
  assign pslverr_o = access && (!mapped || cmd_refused || apply_refused);
  assign prdata_o  = (read && mapped) ? read_data : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Check commands in their access cycle
  assign cmd_write = write && index == RegCmd;
  assign cmd_op = pwdata_i[OpWidth-1:0];
  assign cmd_cpu = cmd_op inside {CMD_READ, CMD_WRITE, CMD_READ_CLEAR, CMD_FILL};
  assign cmd_reserved = !cmd_cpu && !(cmd_op inside {CMD_NONE, CMD_APPLY});
  assign addr_ok = count_sum_t'(cpu_addr_q) < WordCount;
  assign fill_ok = (fill_count_q != '0) &&
      (count_sum_t'(cpu_addr_q) + count_sum_t'(fill_count_q) <= WordCount);
  assign cpu_ok = ready_i && !busy_i && addr_ok && (cmd_op != CMD_FILL || fill_ok);
  assign cmd_refused = cmd_write && (cmd_reserved || (cmd_cpu && !cpu_ok));

  assign apply_o = cmd_write && cmd_op == CMD_APPLY;
  assign apply_prog_o = pwdata_i[CmdProgLsb+:ProgWidth];
  assign apply_refused = apply_o && !apply_ok_i;

  // Hand an accepted command to the access unit
  always_comb begin
    cmd_o       = '0;
    cmd_o.valid = cmd_write && cmd_cpu && cpu_ok;
    cmd_o.op    = cmd_op_e'(cmd_op);
    cmd_o.addr  = word_addr_t'(cpu_addr_q);
    cmd_o.data  = {wdata_hi_q, wdata_lo_q};
    cmd_o.count = (cmd_op == CMD_FILL) ? fill_count_q : fill_count_t'(1);
  end

  // Open the configuration clock only for writes to its registers
  assign config_write = stage_write || (write && index inside {RegIntEnable, RegCpuWait,
      RegCpuAddr, RegFillCount, RegCpuWdataLo, RegCpuWdataHi});

  tcms_clock_gate u_config_gate (
      .clk_i    (clk_i),
      .en_i     (config_write),
      .test_en_i(test_en_i),
      .clk_o    (config_clk)
  );

  always_ff @(posedge config_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q      <= '0;
      int_enable_q <= '0;
      cpu_wait_q   <= CpuWaitReset;
      cpu_addr_q   <= '0;
      fill_count_q <= '0;
      wdata_lo_q   <= '0;
      wdata_hi_q   <= '0;
    end else if (config_write) begin
      unique case (index)
        RegIntEnable:  int_enable_q <= pwdata_i[IntWidth-1:0];
        RegCpuWait:    cpu_wait_q <= pwdata_i[CpuWaitWidth-1:0];
        RegCpuAddr:    cpu_addr_q <= pwdata_i[CpuAddrWidth-1:0];
        RegFillCount:  fill_count_q <= pwdata_i[FillCountWidth-1:0];
        RegCpuWdataLo: wdata_lo_q <= pwdata_i;
        RegCpuWdataHi: wdata_hi_q <= pwdata_i;
        default:       ;
      endcase
      if (stage_write) begin
        unique case (field)
          FieldRegion: stage_q.region <= region_t'(pwdata_i[$bits(region_t)-1:0]);
          FieldCond: begin
            stage_q.cond0 <= cond_t'(pwdata_i[$bits(cond_t)-1:0]);
            stage_q.cond1 <= cond_t'(pwdata_i[CondHiLsb+:$bits(cond_t)]);
          end
          FieldAluLo1: stage_q.lo1 <= alu_t'(pwdata_i[$bits(alu_t)-1:0]);
          FieldAluLo2: stage_q.lo2 <= alu_t'(pwdata_i[$bits(alu_t)-1:0]);
          FieldAluHi1: stage_q.hi1 <= alu_t'(pwdata_i[$bits(alu_t)-1:0]);
          FieldAluHi2: stage_q.hi2 <= alu_t'(pwdata_i[$bits(alu_t)-1:0]);
          FieldOut:    stage_q.out <= out_t'(pwdata_i[$bits(out_t)-1:0]);
          FieldK0:     stage_q.k0 <= pwdata_i;
          FieldK1:     stage_q.k1 <= pwdata_i;
          default:     ;
        endcase
      end
    end
  end

  // Show CPU_DONE from the cycle in which busy falls, together with the read data.
  // Its event counts as one cycle earlier, so a clear in the cycle of done_i
  // removes it, whereas the other bits stay set when their event meets the clear.
  always_comb begin
    int_visible             = int_status_q;
    int_visible[IntCpuDone] = int_status_q[IntCpuDone] || done_i;
  end

  // Update the interrupt status
  always_comb begin
    int_events                  = '0;
    int_events[IntReqError]     = error_i;
    int_events[IntApplyRefused] = apply_refused;
    int_events[IntCmdRefused]   = cmd_refused;
    int_clear                   = (write && index == RegIntStatus) ? pwdata_i[IntWidth-1:0] : '0;
    int_status_d                = (int_visible & ~int_clear) | int_events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
    end else begin
      int_status_q <= int_status_d;
    end
  end

  assign irq_o = |(int_visible & int_enable_q);

  // Counters clear on any write, which wins over an increment
  always_comb begin
    count_event[CountRequests]  = request_i;
    count_event[CountRamReads]  = ram_read_i;
    count_event[CountRamWrites] = ram_write_i;
    count_event[CountErrors]    = error_i;
    count_event[CountBubbles]   = bubble_i;
    for (int i = 0; i < NumCounters; i++) begin
      count_clear[i] = write && index == CounterAddr[i];
    end
  end

  assign count_en = |{count_event, count_clear};

  tcms_clock_gate u_count_gate (
      .clk_i    (clk_i),
      .en_i     (count_en),
      .test_en_i(test_en_i),
      .clk_o    (count_clk)
  );

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    always_ff @(posedge count_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (count_clear[i]) begin
        count_q[i] <= '0;
      end else if (count_event[i]) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  // Outputs
  assign stage_o    = stage_q;
  assign cpu_wait_o = cpu_wait_q;

  // Leave the ignored bus fields unused
  logic unused_bits;
  assign unused_bits = ^{pstrb_i, pprot_i};

  // Bus and command checks
  `TCMS_ASSERT_KNOWN(SelKnown_A, psel_i)
  `TCMS_ASSERT(ReadyOutOfReset_A, $past(rst_ni) |-> pready_o)
  `TCMS_ASSUME(EnableAfterSetup_M, psel_i && !penable_i |=> psel_i && penable_i)
  `TCMS_ASSUME(SetupStable_M, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i)
                              && $stable(pwdata_i))
  `TCMS_ASSERT(AccessKnown_A, access |-> !$isunknown({paddr_i, pwrite_i}))
  `TCMS_ASSERT(ErrorOnlyInAccess_A, pslverr_o |-> access)
  `TCMS_ASSERT(DataOnlyInRead_A, !read |-> prdata_o == '0)
  `TCMS_ASSERT(CmdOnlyWhenFree_A, cmd_o.valid |-> ready_i && !busy_i && !apply_o)
  `TCMS_ASSERT(CmdInArray_A,
               cmd_o.valid |-> count_sum_t'(cmd_o.addr) + count_sum_t'(cmd_o.count) <= WordCount)
  `TCMS_ASSERT(DoneNotBusy_A, done_i |-> !busy_i)
  `TCMS_ASSERT(ClearWins_A, count_clear[CountRequests] |=> count_q[CountRequests] == '0)
  `TCMS_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `TCMS_ASSERT_KNOWN(StageKnown_A, stage_o)

  `TCMS_COVER(CmdRefused_C, cmd_refused)
  `TCMS_COVER(ApplyRefused_C, apply_refused)
  `TCMS_COVER(ClearWithEvent_C, count_clear[CountRequests] && request_i)
  `TCMS_COVER(W1cWithEvent_C, int_clear[IntReqError] && error_i)

endmodule

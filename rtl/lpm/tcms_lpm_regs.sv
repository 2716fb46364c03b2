// LPM registers

`include "tcms_assert.svh"

module tcms_lpm_regs
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              test_en_i,
    // APB4 slave
    input  logic           [ApbAddrWidth-1:0] paddr_i,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic           [    RegWidth-1:0] pwdata_i,
    output logic           [    RegWidth-1:0] prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o,
    // Commands and ranges
    output cmd_t                              cmd_o,
    output level_range_t   [      Levels-1:0] ranges_o,
    // Engine status
    input  logic                              ready_i,
    input  logic                              busy_i,
    input  result_t                           result_i,
    input  logic                              done_i,
    input  logic                              full_i,
    input  logic                              not_found_i,
    input  logic                              bubble_i,
    input  node_count_t    [      Levels-1:0] node_counts_i,
    input  segment_count_t [    Segments-1:0] segment_counts_i,
    input  route_count_t                      route_count_i,
    input  logic                              default_set_i,
    // Lookup outcomes, cycle t + L
    input  route_result_t                     route_result_i
);

  localparam int unsigned RegAddrWidth = ApbAddrWidth - 2;
  localparam int unsigned BlockWidth = ApbAddrWidth - 8;
  localparam int unsigned EntryWidth = 6;
  localparam int unsigned IntWidth = 5;
  localparam int unsigned NumCounters = 9;
  localparam int unsigned OpWidth = 3;
  localparam int unsigned LengthFieldWidth = 7;
  localparam int unsigned KeyLoWidth = (KeyWidth < RegWidth) ? KeyWidth : RegWidth;
  localparam bit KeyHiStored = KeyWidth > RegWidth;
  localparam int unsigned KeyHiWidth = KeyHiStored ? KeyWidth - RegWidth : 1;
  localparam int unsigned RangeEndWidth = RangeWidth + 1;
  localparam logic [Levels-1:0] HashedMask = {Levels{1'b1}} << DirectLevels;

  typedef logic [RegWidth-1:0] reg_t;
  typedef logic [RegAddrWidth-1:0] reg_addr_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [IntWidth-1:0] int_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef logic [OpWidth-1:0] op_field_t;
  typedef logic [LengthFieldWidth-1:0] length_field_t;
  typedef logic [KeyLoWidth-1:0] key_lo_t;
  typedef logic [KeyHiWidth-1:0] key_hi_t;
  typedef logic [RangeEndWidth-1:0] range_end_t;

  // Register offsets
  localparam reg_addr_t RegId = reg_addr_t'(12'h000 >> 2);
  localparam reg_addr_t RegParams = reg_addr_t'(12'h004 >> 2);
  localparam reg_addr_t RegStatus = reg_addr_t'(12'h008 >> 2);
  localparam reg_addr_t RegCmd = reg_addr_t'(12'h00C >> 2);
  localparam reg_addr_t RegIntStatus = reg_addr_t'(12'h010 >> 2);
  localparam reg_addr_t RegIntEnable = reg_addr_t'(12'h014 >> 2);
  localparam reg_addr_t RegUpdateWait = reg_addr_t'(12'h018 >> 2);
  localparam reg_addr_t RegKeyLo = reg_addr_t'(12'h020 >> 2);
  localparam reg_addr_t RegKeyHi = reg_addr_t'(12'h024 >> 2);
  localparam reg_addr_t RegLength = reg_addr_t'(12'h028 >> 2);
  localparam reg_addr_t RegNextHop = reg_addr_t'(12'h02C >> 2);
  localparam reg_addr_t RegResult = reg_addr_t'(12'h030 >> 2);
  localparam reg_addr_t RegRoutes = reg_addr_t'(12'h034 >> 2);
  localparam reg_addr_t RegCounters = reg_addr_t'(12'h040 >> 2);

  // Arrays of 0x100 bytes, one register per level or segment
  localparam block_t RangeBlock = block_t'(12'h100 >> 8);
  localparam block_t NodesBlock = block_t'(12'h200 >> 8);
  localparam block_t SegmentBlock = block_t'(12'h300 >> 8);

  // Fixed values
  localparam reg_t IdValue = 32'h4C50_4D00;
  localparam reg_t ParamsValue = reg_t'((Segments << 24) | (DirectLevels << 21) | (Levels << 16) |
                                        (Latency << 8) | KeyWidth);
  localparam update_wait_t UpdateWaitReset = update_wait_t'(16);

  // Field positions
  localparam int unsigned IntCmdDone = 0;
  localparam int unsigned IntFull = 1;
  localparam int unsigned IntNotFound = 2;
  localparam int unsigned IntCmdRefused = 3;
  localparam int unsigned IntRangeRefused = 4;
  localparam int unsigned RangeCountLsb = 8;
  localparam int unsigned ResultHitBit = 4;
  localparam int unsigned ResultDefaultBit = 5;
  localparam int unsigned ResultLengthLsb = 8;
  localparam int unsigned ResultNextHopLsb = 16;

  // Counter order, at consecutive offsets from RegCounters
  localparam int unsigned CountLookups = 0;
  localparam int unsigned CountHits = 1;
  localparam int unsigned CountMisses = 2;
  localparam int unsigned CountDefaults = 3;
  localparam int unsigned CountCommands = 4;
  localparam int unsigned CountFulls = 5;
  localparam int unsigned CountNotFounds = 6;
  localparam int unsigned CountRangeRefusals = 7;
  localparam int unsigned CountBubbles = 8;

  // Range of a level after reset
  function automatic level_range_t range_reset(int unsigned level);
    level_range_t range;
    range = '0;
    if (HashedMask[level] && level - DirectLevels < Segments) begin
      range.first = range_field_t'(level - DirectLevels);
      range.count = range_field_t'(1);
    end
    return range;
  endfunction

  // Ranges of every level after reset
  function automatic level_range_t [Levels-1:0] ranges_reset();
    level_range_t [Levels-1:0] ranges;
    for (int unsigned j = 0; j < Levels; j++) begin
      ranges[j] = range_reset(j);
    end
    return ranges;
  endfunction

  // Range register in the register layout
  function automatic reg_t range_field(level_range_t range);
    reg_t value;
    value = '0;
    value[RangeWidth-1:0] = range.first;
    value[RangeCountLsb+:RangeWidth] = range.count;
    return value;
  endfunction

  // Every hashed level owns a legal range, and no segment has two owners
  function automatic logic ranges_legal(level_range_t [Levels-1:0] ranges);
    logic        legal;
    int unsigned first;
    int unsigned count;
    int unsigned owners;
    legal = 1'b1;
    for (int unsigned j = 0; j < Levels; j++) begin
      first = int'(ranges[j].first);
      count = int'(ranges[j].count);
      if (!HashedMask[j]) begin
        legal &= (first == 0) && (count == 0);
      end else begin
        legal &= ($countones(ranges[j].count) <= 1) && (first + count <= Segments);
      end
    end
    for (int unsigned s = 0; s < Segments; s++) begin
      owners = 0;
      for (int unsigned j = DirectLevels; j < Levels; j++) begin
        if (s >= int'(ranges[j].first) && s < int'(ranges[j].first) + int'(ranges[j].count)) begin
          owners++;
        end
      end
      legal &= owners <= 1;
    end
    return legal;
  endfunction

  // Transfer
  reg_addr_t                       index;
  block_t                          block;
  entry_t                          entry;
  logic                            access;
  logic                            write;
  logic                            read;
  logic                            mapped;
  logic                            pready_q;

  // Address selects
  logic                            control_mapped;
  logic          [NumCounters-1:0] counter_sel;
  logic          [     Levels-1:0] range_sel;
  logic          [     Levels-1:0] nodes_sel;
  logic          [   Segments-1:0] segment_sel;

  // Read data
  reg_t                            control_data;
  reg_t                            counter_data;
  reg_t                            range_data;
  reg_t                            nodes_data;
  reg_t                            segment_data;
  reg_t                            read_data;
  reg_t                            result_data;
  reg_t                            key_hi_data;

  // Operands and enables on a clock that runs only for their writes
  logic                            config_write;
  logic                            config_clk;
  int_t                            int_enable_q;
  update_wait_t                    update_wait_q;
  key_lo_t                         key_lo_q;
  length_field_t                   length_q;
  next_hop_t                       next_hop_q;
  key_t                            cmd_key;

  // Commands
  logic                            cmd_write;
  op_field_t                       cmd_op;
  logic                            cmd_active;
  logic                            cmd_reserved;
  logic                            cmd_needs_length;
  logic                            length_too_long;
  logic                            cmd_blocked;
  logic                            cmd_refused;
  logic                            cmd_accept;

  // Ranges
  logic                            range_write;
  range_field_t                    new_first;
  range_field_t                    new_count;
  range_end_t                      new_end;
  logic                            count_ok;
  logic                            end_ok;
  logic                            level_empty;
  logic          [     Levels-1:0] nodes_empty;
  logic          [     Levels-1:0] overlap;
  logic                            range_ok;
  logic                            range_take;
  logic                            range_refused;
  logic                            range_clk;
  level_range_t  [     Levels-1:0] ranges_q;

  // Interrupts and counters
  int_t                            int_status_q;
  int_t                            int_status_d;
  int_t                            int_events;
  int_t                            int_clear;
  logic                            lookup_done;
  logic          [NumCounters-1:0] count_event;
  logic          [NumCounters-1:0] count_clear;
  logic          [NumCounters-1:0] count_en;
  logic          [NumCounters-1:0] count_clk;
  counter_t                        count_q          [NumCounters];

  // Decode the transfer
  assign index  = paddr_i[ApbAddrWidth-1:2];
  assign block  = paddr_i[ApbAddrWidth-1:8];
  assign entry  = paddr_i[EntryWidth+1:2];
  assign access = psel_i && penable_i && pready_q;
  assign write  = access && pwrite_i;
  assign read   = access && !pwrite_i;

  // Select the arrays, only the hashed levels in the range block
  always_comb begin
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_sel[i] = index == RegCounters + reg_addr_t'(i);
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      range_sel[j] = HashedMask[j] && (block == RangeBlock) && (entry == entry_t'(j));
      nodes_sel[j] = (block == NodesBlock) && (entry == entry_t'(j));
    end
    for (int unsigned s = 0; s < Segments; s++) begin
      segment_sel[s] = (block == SegmentBlock) && (entry == entry_t'(s));
    end
  end

  // Format the result
  always_comb begin
    result_data                                 = '0;
    result_data[$bits(result_code_e)-1:0]       = result_i.code;
    result_data[ResultHitBit]                   = result_i.hit;
    result_data[ResultDefaultBit]               = result_i.is_default;
    result_data[ResultLengthLsb+:LengthWidth]   = result_i.length;
    result_data[ResultNextHopLsb+:NextHopWidth] = result_i.next_hop;
  end

  // Read the fixed registers
  always_comb begin
    control_mapped = 1'b1;
    control_data   = '0;
    unique case (index)
      RegId:         control_data = IdValue;
      RegParams:     control_data = ParamsValue;
      RegStatus:     control_data = reg_t'({default_set_i, busy_i, ready_i});
      RegCmd:        control_data = '0;
      RegIntStatus:  control_data = reg_t'(int_status_q);
      RegIntEnable:  control_data = reg_t'(int_enable_q);
      RegUpdateWait: control_data = reg_t'(update_wait_q);
      RegKeyLo:      control_data = reg_t'(key_lo_q);
      RegKeyHi:      control_data = key_hi_data;
      RegLength:     control_data = reg_t'(length_q);
      RegNextHop:    control_data = reg_t'(next_hop_q);
      RegResult:     control_data = result_data;
      RegRoutes:     control_data = reg_t'(route_count_i);
      default:       control_mapped = 1'b0;
    endcase
  end

  // Read the arrays as an OR of their selected entries
  always_comb begin
    counter_data = '0;
    range_data   = '0;
    nodes_data   = '0;
    segment_data = '0;
    for (int unsigned i = 0; i < NumCounters; i++) begin
      counter_data |= counter_sel[i] ? reg_t'(count_q[i]) : '0;
    end
    for (int unsigned j = 0; j < Levels; j++) begin
      range_data |= range_sel[j] ? range_field(ranges_q[j]) : '0;
      nodes_data |= nodes_sel[j] ? reg_t'(node_counts_i[j]) : '0;
    end
    for (int unsigned s = 0; s < Segments; s++) begin
      segment_data |= segment_sel[s] ? reg_t'(segment_counts_i[s]) : '0;
    end
  end

  assign mapped = control_mapped || |{counter_sel, range_sel, nodes_sel, segment_sel};
  assign read_data = control_data | counter_data | range_data | nodes_data | segment_data;

  // Complete every transfer at once
  assign pready_o = pready_q;
  assign pslverr_o = access && (!mapped || cmd_refused || range_refused);
  assign prdata_o = (read && mapped) ? read_data : '0;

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
  assign cmd_active = cmd_op != CMD_NONE;
  assign cmd_reserved = cmd_op > CMD_CLEAR;
  assign cmd_needs_length = cmd_op inside {CMD_INSERT, CMD_DELETE, CMD_FIND};
  assign length_too_long = length_q > length_field_t'(KeyWidth);
  assign cmd_blocked = !ready_i || busy_i || cmd_reserved || (cmd_needs_length && length_too_long);
  assign cmd_refused = cmd_write && cmd_active && cmd_blocked;
  assign cmd_accept = cmd_write && cmd_active && !cmd_blocked;

  // Hand an accepted command to the engine
  always_comb begin
    cmd_o.valid       = cmd_accept;
    cmd_o.op          = cmd_op_e'(cmd_op);
    cmd_o.key         = cmd_key;
    cmd_o.length      = length_t'(length_q);
    cmd_o.next_hop    = next_hop_q;
    cmd_o.update_wait = update_wait_q;
  end

  // Open the operand clock only for writes to its registers
  assign config_write = write && ((index inside {RegIntEnable, RegUpdateWait, RegKeyLo, RegLength,
      RegNextHop}) || (KeyHiStored && index == RegKeyHi));

  tcms_clock_gate u_config_gate (
      .clk_i    (clk_i),
      .en_i     (config_write),
      .test_en_i(test_en_i),
      .clk_o    (config_clk)
  );

  always_ff @(posedge config_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      int_enable_q  <= '0;
      update_wait_q <= UpdateWaitReset;
      key_lo_q      <= '0;
      length_q      <= '0;
      next_hop_q    <= '0;
    end else if (config_write) begin
      unique case (index)
        RegIntEnable:  int_enable_q <= pwdata_i[IntWidth-1:0];
        RegUpdateWait: update_wait_q <= pwdata_i[UpdateWaitWidth-1:0];
        RegKeyLo:      key_lo_q <= pwdata_i[KeyLoWidth-1:0];
        RegLength:     length_q <= pwdata_i[LengthFieldWidth-1:0];
        RegNextHop:    next_hop_q <= pwdata_i[NextHopWidth-1:0];
        default:       ;
      endcase
    end
  end

  // Keep the upper key word only in builds with keys past 32 bits
  if (KeyHiStored) begin : g_key_hi
    key_hi_t key_hi_q;

    always_ff @(posedge config_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        key_hi_q <= '0;
      end else if (config_write && index == RegKeyHi) begin
        key_hi_q <= pwdata_i[KeyHiWidth-1:0];
      end
    end

    assign key_hi_data = reg_t'(key_hi_q);
    assign cmd_key     = {key_hi_q, key_lo_q};
  end else begin : g_key_lo
    assign key_hi_data = '0;
    assign cmd_key     = key_t'(key_lo_q);
  end

  // Check a range write against its level and every other hashed level
  assign range_write = write && |range_sel;
  assign new_first   = pwdata_i[RangeWidth-1:0];
  assign new_count   = pwdata_i[RangeCountLsb+:RangeWidth];
  assign new_end     = range_end_t'(new_first) + range_end_t'(new_count);
  assign count_ok    = (new_count & (new_count - 1'b1)) == '0;
  assign end_ok      = new_end <= range_end_t'(Segments);

  always_comb begin
    for (int unsigned j = 0; j < Levels; j++) begin
      nodes_empty[j] = node_counts_i[j] == '0;
      overlap[j] = HashedMask[j] && !range_sel[j] && (ranges_q[j].count != '0) &&
          (new_count != '0) && (range_end_t'(new_first) < range_end_t'(ranges_q[j].first) +
          range_end_t'(ranges_q[j].count)) && (range_end_t'(ranges_q[j].first) < new_end);
    end
  end

  assign level_empty = |(range_sel & nodes_empty);
  assign range_ok = ready_i && !busy_i && level_empty && count_ok && end_ok && !(|overlap);
  assign range_take = range_write && range_ok;
  assign range_refused = range_write && !range_ok;

  tcms_clock_gate u_range_gate (
      .clk_i    (clk_i),
      .en_i     (range_take),
      .test_en_i(test_en_i),
      .clk_o    (range_clk)
  );

  // Hold the ranges of the hashed levels, and tie the direct levels to 0
  for (genvar j = 0; j < Levels; j++) begin : g_range
    if (!HashedMask[j]) begin : g_direct
      assign ranges_q[j] = '0;
    end else begin : g_hashed
      level_range_t range_q;

      always_ff @(posedge range_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          range_q <= range_reset(j);
        end else if (range_take && range_sel[j]) begin
          range_q.first <= new_first;
          range_q.count <= new_count;
        end
      end

      assign ranges_q[j] = range_q;
    end
  end

  assign ranges_o = ranges_q;

  // Update the interrupt status, where an event wins over a clear
  always_comb begin
    int_events                  = '0;
    int_events[IntCmdDone]      = done_i;
    int_events[IntFull]         = full_i;
    int_events[IntNotFound]     = not_found_i;
    int_events[IntCmdRefused]   = cmd_refused;
    int_events[IntRangeRefused] = range_refused;
    int_clear                   = (write && index == RegIntStatus) ? pwdata_i[IntWidth-1:0] : '0;
    int_status_d                = (int_status_q & ~int_clear) | int_events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_status_q <= '0;
    end else begin
      int_status_q <= int_status_d;
    end
  end

  assign irq_o = |(int_status_q & int_enable_q);

  // Collect the counter events
  assign lookup_done = route_result_i.kind == OP_LOOKUP;

  always_comb begin
    count_event[CountLookups] = lookup_done;
    count_event[CountHits] = lookup_done && route_result_i.hit && !route_result_i.is_default;
    count_event[CountMisses] = lookup_done && !route_result_i.hit;
    count_event[CountDefaults] = lookup_done && route_result_i.is_default;
    count_event[CountCommands] = cmd_accept;
    count_event[CountFulls] = full_i;
    count_event[CountNotFounds] = not_found_i;
    count_event[CountRangeRefusals] = range_refused;
    count_event[CountBubbles] = bubble_i;
  end

  // Clock each counter only for its own event or clear, and let the clear win
  for (genvar i = 0; i < NumCounters; i++) begin : g_counter
    assign count_clear[i] = write && counter_sel[i];
    assign count_en[i]    = count_event[i] || count_clear[i];

    tcms_clock_gate u_count_gate (
        .clk_i    (clk_i),
        .en_i     (count_en[i]),
        .test_en_i(test_en_i),
        .clk_o    (count_clk[i])
    );

    counter_t counter_q;

    always_ff @(posedge count_clk[i] or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q <= '0;
      end else if (count_clear[i]) begin
        counter_q <= '0;
      end else if (count_event[i]) begin
        counter_q <= counter_q + 1'b1;
      end
    end

    assign count_q[i] = counter_q;
  end

  // Leave the ignored address bits and lookup fields unused
  logic unused_bits;
  assign unused_bits = ^{paddr_i[1:0], pwdata_i, route_result_i};

  // Field widths of this build
  `TCMS_ASSERT_INIT(KeyFits_A, KeyWidth < (1 << 8) && KeyWidth <= 2 * RegWidth)
  `TCMS_ASSERT_INIT(LengthFits_A, LengthWidth <= LengthFieldWidth)
  `TCMS_ASSERT_INIT(ParamsFit_A, Latency < 32 && Levels < 32 && DirectLevels < 8 && Segments < 32)
  `TCMS_ASSERT_INIT(EntriesFit_A, Levels <= (1 << EntryWidth) && Segments <= (1 << EntryWidth))
  `TCMS_ASSERT_INIT(NextHopFits_A, NextHopWidth <= RegWidth - ResultNextHopLsb)
  `TCMS_ASSERT_INIT(ResetRangesLegal_A, ranges_legal(ranges_reset()))

  // Bus checks
  `TCMS_ASSERT_KNOWN(SelKnown_A, psel_i)
  `TCMS_ASSERT(ReadyOutOfReset_A, $past(rst_ni) |-> pready_o)
  `TCMS_ASSUME(EnableAfterSetup_M, psel_i && !penable_i |=> psel_i && penable_i)
  `TCMS_ASSUME(SetupStable_M, psel_i && !penable_i |=> $stable(paddr_i) && $stable(pwrite_i)
                              && $stable(pwdata_i))
  `TCMS_ASSERT(AccessKnown_A, access |-> !$isunknown({paddr_i, pwrite_i}))
  `TCMS_ASSERT(ErrorOnlyInAccess_A, pslverr_o |-> access)
  `TCMS_ASSERT(DataOnlyInRead_A, !read |-> prdata_o == '0)

  // Command checks
  `TCMS_ASSERT(CmdOnlyWhenFree_A, cmd_o.valid |-> ready_i && !busy_i)
  `TCMS_ASSERT(CmdLengthLegal_A,
               cmd_o.valid && cmd_o.op <= CMD_FIND |-> length_q <= length_field_t'(KeyWidth))
  `TCMS_ASSERT(CmdRefusedFlagged_A, cmd_refused |=> int_status_q[IntCmdRefused])

  // The engine raises done_i in the cycle before a command completes, so the
  // flags and counters registered from it read their new values on completion
  `TCMS_ASSERT(DoneThenIdle_A, done_i |=> !busy_i)
  `TCMS_ASSERT(OutcomeWithDone_A, full_i || not_found_i |-> done_i)
  `TCMS_ASSERT(DefaultIsHit_A, lookup_done && route_result_i.is_default |-> route_result_i.hit)

  // Range checks
  `TCMS_ASSERT(RangesLegal_A, ranges_legal(ranges_q))
  `TCMS_ASSERT(RangeRefusedStable_A, range_refused |=> $stable(ranges_q))
  `TCMS_ASSERT(RangeTakenOnEmpty_A, range_take |-> ready_i && !busy_i && level_empty)
  `TCMS_ASSERT_KNOWN(RangesKnown_A, ranges_o)

  // Interrupt and counter checks
  `TCMS_ASSERT(ClearWins_A, count_clear[CountLookups] |=> count_q[CountLookups] == '0)
  `TCMS_ASSERT(EventWinsOverW1c_A, int_events[IntCmdDone] |=> int_status_q[IntCmdDone])
  `TCMS_ASSERT_KNOWN(IrqKnown_A, irq_o)
  `TCMS_ASSERT_KNOWN(CmdValidKnown_A, cmd_o.valid)

  `TCMS_COVER(CmdRefused_C, cmd_refused)
  `TCMS_COVER(RangeTaken_C, range_take)
  `TCMS_COVER(RangeRefused_C, range_refused)
  `TCMS_COVER(ClearWithEvent_C, count_clear[CountLookups] && lookup_done)
  `TCMS_COVER(W1cWithEvent_C, int_clear[IntCmdDone] && done_i)

endmodule

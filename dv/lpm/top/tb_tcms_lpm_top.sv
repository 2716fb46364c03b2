// LPM lookup top-level testbench

module tb_tcms_lpm_top;

  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_ref_pkg::*;

  // Clock, sizes and limits
  localparam real HalfPeriod = 1.25;
  localparam real Period = 2.5;
  localparam int unsigned Latency = RefLatency;
  localparam int unsigned LengthBits = $clog2(KeyWidth + 1);
  localparam int unsigned HopBits = NextHopWidth;
  localparam int unsigned HashedLevels = Levels - DirectLevels;
  localparam int unsigned SegmentEntries = 2 * SegmentBuckets * SegmentWays;
  localparam int unsigned RouteEntries = 2 * RouteBuckets * RouteWays;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned MessageLimit = 40;
  localparam int unsigned WaitLimit = 200000;
  localparam longint unsigned WatchdogCycles = 64'd20_000_000;
  localparam longint Never = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam ref_key_t KeyMask = (KeyWidth >= 64) ? '1 : ((ref_key_t'(1) << KeyWidth) - 1);

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegParams = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegIntStatus = 12'h010;
  localparam logic [11:0] RegIntEnable = 12'h014;
  localparam logic [11:0] RegUpdateWait = 12'h018;
  localparam logic [11:0] RegKeyLo = 12'h020;
  localparam logic [11:0] RegKeyHi = 12'h024;
  localparam logic [11:0] RegLength = 12'h028;
  localparam logic [11:0] RegNextHop = 12'h02C;
  localparam logic [11:0] RegResult = 12'h030;
  localparam logic [11:0] RegRoutes = 12'h034;
  localparam logic [11:0] RegCounters = 12'h040;
  localparam logic [11:0] RegRange = 12'h100;
  localparam logic [11:0] RegNodes = 12'h200;
  localparam logic [11:0] RegSegmentNodes = 12'h300;
  localparam logic [31:0] IdValue = 32'h4C50_4D00;
  localparam logic [31:0] ParamsValue = {
    3'd0, 5'(Segments), 3'(DirectLevels), 5'(Levels), 3'd0, 5'(Latency), 8'(KeyWidth)
  };
  localparam int unsigned UpdateWaitReset = 16;

  // Counters, in register order
  localparam int unsigned CntLookups = 0;
  localparam int unsigned CntHits = 1;
  localparam int unsigned CntMisses = 2;
  localparam int unsigned CntDefaults = 3;
  localparam int unsigned CntCommands = 4;
  localparam int unsigned CntFulls = 5;
  localparam int unsigned CntNotFounds = 6;
  localparam int unsigned CntRangeRefusals = 7;
  localparam int unsigned CntBubbles = 8;
  localparam int unsigned CounterCount = 9;

  // Interrupt bits
  localparam int unsigned IntDone = 0;
  localparam int unsigned IntFull = 1;
  localparam int unsigned IntNotFound = 2;
  localparam int unsigned IntCmdRefused = 3;
  localparam int unsigned IntRangeRefused = 4;
  localparam int unsigned IntBits = 5;

  // Command codes
  localparam int unsigned OpNone = 0;
  localparam int unsigned OpInsert = 1;
  localparam int unsigned OpDelete = 2;
  localparam int unsigned OpFind = 3;
  localparam int unsigned OpLookup = 4;
  localparam int unsigned OpClear = 5;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_en = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  // Lookup and response ports
  logic                  lkp_valid = 1'b0;
  logic                  lkp_ready;
  logic [KeyWidth-1:0]   lkp_key = '0;
  logic                  rsp_valid;
  logic                  rsp_hit;
  logic                  rsp_default;
  logic [LengthBits-1:0] rsp_length;
  logic [   HopBits-1:0] rsp_next_hop;

  // Register port
  logic [          11:0] paddr = '0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  `include "tb_tcms_lpm_top_dut.svh"

  // Cycle watchdog
  tcms_tb_watchdog #(.Cycles(WatchdogCycles)) u_watchdog (.clk_i(clk));

  // Free-running clock of the enable probe
  assign tcms_salu_enable_probe_pkg::free_clk = clk;

  // Messages and verdict
  longint      cycle = 0;
  int unsigned errors = 0;
  string       test_name;

  function automatic void fail(string text);
    if (errors < MessageLimit) $error("[cycle %0d] %s", cycle, text);
    else if (errors == MessageLimit) $display("[cycle %0d] further failures not shown", cycle);
    errors++;
  endfunction

  function automatic void note(string text);
    $display("[cycle %0d] %s", cycle, text);
  endfunction

  function automatic void check_equal(string what, longint unsigned seen,
                                      longint unsigned expected);
    if (seen != expected) fail($sformatf("%s is %0d (0x%0h), expected %0d", what, seen, seen,
                                         expected));
  endfunction

  // Reference models. The main one takes each command in its access cycle; the
  // second one takes a changing command when its write op enters, so it holds the
  // route set that each op sees, which gives the exact answer and read count.
  tcms_lpm_ref model = new();
  tcms_lpm_ref order = new();

  function automatic string answer_text(ref_answer_t answer);
    if (!answer.hit) return "miss";
    if (answer.is_default) return $sformatf("default hop 0x%04h", answer.next_hop);
    return $sformatf("/%0d hop 0x%04h", answer.length, answer.next_hop);
  endfunction

  function automatic bit answer_same(ref_answer_t first, ref_answer_t second);
    return first.hit == second.hit && first.is_default == second.is_default &&
        first.length == second.length && first.next_hop == second.next_hop;
  endfunction

  function automatic ref_answer_t no_answer();
    ref_answer_t answer;
    answer.hit = 1'b0;
    answer.is_default = 1'b0;
    answer.length = 0;
    answer.next_hop = 0;
    return answer;
  endfunction

  function automatic logic [31:0] result_word(ref_result_t result);
    return {
      16'(result.next_hop),
      1'b0,
      7'(result.length),
      2'b00,
      result.is_default,
      result.hit,
      1'b0,
      3'(result.code)
    };
  endfunction

  function automatic string key_text(ref_key_t key);
    return $sformatf("%0h", key & KeyMask);
  endfunction

  // ------------------------------------------------------------------
  // Register and engine state expected at the ports
  // ------------------------------------------------------------------

  // Events that take effect at the start of a cycle
  typedef struct packed {
    logic [CounterCount-1:0] inc;
    logic [IntBits-1:0]      int_set;
    logic                    result_set;
    logic [31:0]             result;
  } due_t;

  due_t due[longint];

  function automatic due_t due_at(longint at);
    due_t item = '0;
    if (due.exists(at)) item = due[at];
    return item;
  endfunction

  function automatic void due_count(longint at, int unsigned counter);
    due_t item = due_at(at);
    item.inc[counter] = 1'b1;
    due[at] = item;
  endfunction

  function automatic void due_int(longint at, int unsigned bit_index);
    due_t item = due_at(at);
    item.int_set[bit_index] = 1'b1;
    due[at] = item;
  endfunction

  function automatic void due_result(longint at, logic [31:0] word);
    due_t item = due_at(at);
    item.result_set = 1'b1;
    item.result = word;
    due[at] = item;
  endfunction

  // Register values
  logic        [        31:0] counters         [CounterCount];
  logic        [ IntBits-1:0] int_status;
  logic        [ IntBits-1:0] int_enable;
  logic        [         7:0] update_wait;
  logic        [        31:0] key_lo;
  logic        [        31:0] key_hi;
  logic        [         6:0] length_reg;
  logic        [        15:0] next_hop_reg;
  logic        [        31:0] result_reg;

  // Writes of the current cycle, applied at its end
  logic        [CounterCount-1:0] counter_clear_now;
  logic        [ IntBits-1:0] w1c_now;
  bit                         write_now;
  logic        [        11:0] write_word_now;
  logic        [        31:0] write_data_now;

  // Reset and the clear after it
  longint                     release_cycle = 0;
  int unsigned                reset_count = 0;
  bit                         edge_in_reset = 1'b1;

  // Command in progress and its ops
  bit                         cmd_active = 1'b0;
  int unsigned                cmd_op;
  longint                     cmd_access = -1;
  longint                     cmd_done = Never;
  int unsigned                cmd_wait;
  ref_key_t                   cmd_key;
  int unsigned                cmd_length;
  int unsigned                cmd_next_hop;
  ref_result_t                cmd_result;
  bit                         cmd_changes;
  int unsigned                cmd_bubbles;
  int unsigned                cmd_window = 0;
  longint                     cmd_probe_enter = -1;
  longint                     cmd_write_enter = -1;
  bit                         op_pending = 1'b0;
  bit                         op_is_write = 1'b0;
  longint                     op_from;
  longint                     clear_apply_at = -1;
  longint                     last_done = -1;

  // Entry counts before the command in progress
  int unsigned                snap_routes;
  bit                         snap_default;
  int unsigned                snap_nodes       [Levels];
  int unsigned                snap_segments    [Segments];

  // Totals since the last reset
  longint unsigned            reads_expected = 0;
  longint unsigned            reads_base = 0;
  longint unsigned            bubbles_total = 0;
  longint unsigned            ready_low_total = 0;
  longint unsigned            clear_low_total = 0;
  longint unsigned            commands_total = 0;
  longint unsigned            refusals_total = 0;
  longint unsigned            accepted_total = 0;
  longint unsigned            responses_total = 0;
  longint unsigned            window_lookups = 0;
  longint unsigned            window_old_seen = 0;
  longint unsigned            window_new_seen = 0;
  longint unsigned            apb_transfers = 0;
  longint                     last_accept = -100;
  longint                     first_accept = -1;
  longint                     last_apb_access = -100;
  bit                         window_switched  [int unsigned];

  function automatic bit status_ready(longint at);
    return at >= release_cycle + ClearRows + Latency + 1;
  endfunction

  function automatic bit status_busy(longint at);
    return cmd_active && at > cmd_access && at < cmd_done;
  endfunction

  // Counts read during a changing command may show either side of it
  function automatic bit counts_moving(longint at);
    return status_busy(at) && (cmd_changes || cmd_op == OpClear);
  endfunction

  function automatic bit clear_sweep(longint at);
    return cmd_active && cmd_op == OpClear && at >= cmd_access + 2 &&
        at <= cmd_access + ClearRows + 1;
  endfunction

  function automatic bit ready_expected(longint at);
    if (at <= release_cycle + ClearRows) return 1'b0;
    if (clear_sweep(at)) return 1'b0;
    if (op_pending && at >= op_from + cmd_wait + 1) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void registers_reset();
    for (int unsigned k = 0; k < CounterCount; k++) counters[k] = '0;
    int_status = '0;
    int_enable = '0;
    update_wait = 8'(UpdateWaitReset);
    key_lo = '0;
    key_hi = '0;
    length_reg = '0;
    next_hop_reg = '0;
    result_reg = '0;
    counter_clear_now = '0;
    w1c_now = '0;
    write_now = 1'b0;
    due.delete();
  endfunction

  // ------------------------------------------------------------------
  // Commands in the model
  // ------------------------------------------------------------------

  function automatic ref_key_t operand_key();
    ref_key_t key = {key_hi, key_lo};
    return key & KeyMask;
  endfunction

  function automatic void snapshot_counts();
    snap_routes  = model.routes();
    snap_default = model.default_set();
    for (int unsigned j = 0; j < Levels; j++) snap_nodes[j] = model.nodes(j);
    for (int unsigned s = 0; s < Segments; s++) snap_segments[s] = model.segment_nodes(s);
  endfunction

  function automatic void cmd_finish(longint done);
    cmd_done = done;
    due_result(done, result_word(cmd_result));
    due_int(done, IntDone);
    if (cmd_result.code == REF_FULL) begin
      due_int(done, IntFull);
      due_count(done, CntFulls);
    end
    if (cmd_result.code == REF_NOT_FOUND) begin
      due_int(done, IntNotFound);
      due_count(done, CntNotFounds);
    end
  endfunction

  function automatic void cmd_start(int unsigned op, longint at);
    snapshot_counts();
    cmd_active = 1'b1;
    cmd_op = op;
    cmd_access = at;
    cmd_done = Never;
    cmd_wait = update_wait;
    cmd_key = operand_key();
    cmd_length = length_reg;
    cmd_next_hop = next_hop_reg;
    cmd_bubbles = 0;
    cmd_probe_enter = -1;
    cmd_write_enter = -1;
    cmd_window++;
    commands_total++;
    case (op)
      OpInsert: cmd_result = model.insert(cmd_key, cmd_length, cmd_next_hop);
      OpDelete: cmd_result = model.remove(cmd_key, cmd_length);
      OpFind:   cmd_result = model.find(cmd_key, cmd_length);
      OpLookup: cmd_result = model.lookup_command(cmd_key);
      default: begin
        cmd_result.code = REF_DONE;
        cmd_result.hit = 1'b0;
        cmd_result.is_default = 1'b0;
        cmd_result.length = 0;
        cmd_result.next_hop = 0;
      end
    endcase
    cmd_changes = model.changes(cmd_result);
    if (op == OpClear) begin
      op_pending = 1'b0;
      clear_apply_at = at + 1;
      cmd_finish(at + ClearRows + Latency + 2);
    end else begin
      op_pending = 1'b1;
      op_is_write = 1'b0;
      op_from = at + 1;
    end
  endfunction

  // Apply the write op to the model of op order
  function automatic void order_apply();
    ref_result_t result;
    case (cmd_op)
      OpInsert: result = order.insert(cmd_key, cmd_length, cmd_next_hop);
      default:  result = order.remove(cmd_key, cmd_length);
    endcase
    if (result.code != cmd_result.code) begin
      fail($sformatf("testbench: the two models disagree on command %0d (%0d against %0d)",
                     cmd_op, result.code, cmd_result.code));
    end
  endfunction

  function automatic void op_enter(longint at, bit bubble);
    if (bubble) begin
      due_count(at + 1, CntBubbles);
      bubbles_total++;
      cmd_bubbles++;
    end
    if (!op_is_write) begin
      cmd_probe_enter = at;
      if (cmd_op == OpLookup) reads_expected += order.lookup_reads(cmd_key);
      else reads_expected += order.probe_reads(cmd_key, cmd_length);
      if (cmd_changes) begin
        op_is_write = 1'b1;
        op_from = at + Latency + 1;
      end else begin
        op_pending = 1'b0;
        cmd_finish(at + Latency + 1);
      end
    end else begin
      cmd_write_enter = at;
      order_apply();
      op_pending = 1'b0;
      cmd_finish(at + Latency + 1);
    end
  endfunction

  // CMD write: refusal rules, then the command
  function automatic bit cmd_write(int unsigned op, longint at);
    bit refused;
    if (op == OpNone) return 1'b0;
    refused = !status_ready(at) || status_busy(at) || op > OpClear ||
        (op >= OpInsert && op <= OpFind && length_reg > KeyWidth);
    if (refused) begin
      due_int(at + 1, IntCmdRefused);
      refusals_total++;
      return 1'b1;
    end
    due_count(at + 1, CntCommands);
    cmd_start(op, at);
    return 1'b0;
  endfunction

  // RANGE write: the block's rules, then the model's
  function automatic bit range_write(int unsigned level, int unsigned first, int unsigned count,
                                     longint at);
    bit taken = 1'b0;
    if (status_ready(at) && !status_busy(at)) begin
      taken = model.range_write(level, first, count);
      if (taken && !order.range_write(level, first, count)) begin
        fail("testbench: the two models disagree on a range write");
      end
    end
    if (!taken) begin
      due_int(at + 1, IntRangeRefused);
      due_count(at + 1, CntRangeRefusals);
    end
    return !taken;
  endfunction

  // ------------------------------------------------------------------
  // Register map
  // ------------------------------------------------------------------

  function automatic int level_of_word(logic [11:0] word, logic [11:0] base);
    if (word < base || word >= base + 12'h100) return -1;
    return int'((word - base) >> 2);
  endfunction

  function automatic bit reg_mapped(logic [11:0] word);
    int index;
    if (word <= RegUpdateWait) return 1'b1;
    if (word >= RegKeyLo && word <= RegRoutes) return 1'b1;
    if (word >= RegCounters && word < RegCounters + 4 * CounterCount) return 1'b1;
    index = level_of_word(word, RegRange);
    if (index >= 0) return index >= DirectLevels && index < Levels;
    index = level_of_word(word, RegNodes);
    if (index >= 0) return index < Levels;
    index = level_of_word(word, RegSegmentNodes);
    if (index >= 0) return index < Segments;
    return 1'b0;
  endfunction

  // Pair of counts: either side of a changing command while it is busy
  function automatic void count_pair(longint at, int unsigned now, int unsigned earlier,
                                     output logic [31:0] first, output logic [31:0] second);
    first  = now;
    second = now;
    if (counts_moving(at)) begin
      first  = earlier;
      second = (cmd_op == OpClear) ? 0 : now;
    end
  endfunction

  // Expected read data; returns 0 for an unmapped address
  function automatic bit reg_read_expect(logic [11:0] word, longint at, output logic [31:0] first,
                                         output logic [31:0] second);
    int index;
    logic [31:0] now_default;
    logic [31:0] old_default;
    first  = '0;
    second = '0;
    if (!reg_mapped(word)) return 1'b0;
    case (word)
      RegId:         first = IdValue;
      RegParams:     first = ParamsValue;
      RegStatus: begin
        count_pair(at, model.default_set(), snap_default, old_default, now_default);
        first  = {29'd0, old_default[0], status_busy(at), status_ready(at)};
        second = {29'd0, now_default[0], status_busy(at), status_ready(at)};
        return 1'b1;
      end
      RegCmd:        first = '0;
      RegIntStatus:  first = 32'(int_status);
      RegIntEnable:  first = 32'(int_enable);
      RegUpdateWait: first = 32'(update_wait);
      RegKeyLo:      first = (KeyWidth >= 32) ? key_lo : (key_lo & 32'(KeyMask));
      RegKeyHi:      first = (KeyWidth > 32) ? key_hi : '0;
      RegLength:     first = 32'(length_reg);
      RegNextHop:    first = 32'(next_hop_reg);
      RegResult:     first = result_reg;
      RegRoutes: begin
        count_pair(at, model.routes(), snap_routes, first, second);
        return 1'b1;
      end
      default: begin
        if (word >= RegCounters && word < RegCounters + 4 * CounterCount) begin
          first = counters[(word-RegCounters)>>2];
        end else if ((index = level_of_word(word, RegRange)) >= 0) begin
          first = {19'd0, 5'(model.range_count(index)), 3'd0, 5'(model.range_first(index))};
        end else if ((index = level_of_word(word, RegNodes)) >= 0) begin
          count_pair(at, model.nodes(index), snap_nodes[index], first, second);
          return 1'b1;
        end else if ((index = level_of_word(word, RegSegmentNodes)) >= 0) begin
          count_pair(at, model.segment_nodes(index), snap_segments[index], first, second);
          return 1'b1;
        end
      end
    endcase
    second = first;
    return 1'b1;
  endfunction

  // Write effects; returns the expected pslverr
  function automatic bit reg_write_effect(logic [11:0] word, logic [31:0] data, longint at);
    int index;
    if (!reg_mapped(word)) return 1'b1;
    case (word)
      RegCmd:       return cmd_write(data[2:0], at);
      RegIntStatus: w1c_now = data[IntBits-1:0];
      RegIntEnable, RegUpdateWait, RegKeyLo, RegKeyHi, RegLength, RegNextHop: begin
        write_now = 1'b1;
        write_word_now = word;
        write_data_now = data;
      end
      default: begin
        if (word >= RegCounters && word < RegCounters + 4 * CounterCount) begin
          counter_clear_now[(word-RegCounters)>>2] = 1'b1;
        end else if ((index = level_of_word(word, RegRange)) >= 0) begin
          return range_write(index, data[4:0], data[12:8], at);
        end
      end
    endcase
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------
  // Lookup driver
  // ------------------------------------------------------------------

  typedef enum int unsigned {
    LkpOff  = 0,
    LkpFull = 1,
    LkpGaps = 2
  } lkp_mode_e;

  lkp_mode_e       lkp_mode = LkpOff;
  int unsigned     gap_percent = 30;
  int unsigned     gap_max = 6;
  longint          lkp_budget = -1;
  ref_key_t        lkp_queue                 [$];
  bit              presenting = 1'b0;
  ref_key_t        presented;
  int unsigned     gap_left = 0;
  longint unsigned valid_low_total = 0;

  // Keys: random, near known routes, or near a focus route
  ref_key_t        known_key                 [$];
  int unsigned     known_length              [$];
  int unsigned     random_key_percent = 25;
  bit              focus_on = 1'b0;
  ref_key_t        focus_key;
  int unsigned     focus_length;
  int unsigned     focus_percent = 40;

  function automatic ref_key_t random_key();
    ref_key_t key = {$urandom, $urandom};
    return key & KeyMask;
  endfunction

  // Keep the top bits of a key and draw the rest
  function automatic ref_key_t vary_below(ref_key_t key, int unsigned keep);
    ref_key_t low;
    if (keep >= KeyWidth) return key & KeyMask;
    low = (ref_key_t'(1) << (KeyWidth - keep)) - 1;
    return ((key & ~low) | (random_key() & low)) & KeyMask;
  endfunction

  // A key under a route, sometimes with its last prefix bit turned
  function automatic ref_key_t key_near(ref_key_t key, int unsigned length);
    ref_key_t near = vary_below(key, length);
    if (length != 0 && $urandom_range(9) == 0) near ^= ref_key_t'(1) << (KeyWidth - length);
    return near & KeyMask;
  endfunction

  function automatic void remember_route(ref_key_t key, int unsigned length);
    known_key.push_back(key & KeyMask);
    known_length.push_back(length);
  endfunction

  function automatic ref_key_t next_key();
    int unsigned draw = $urandom_range(99);
    int unsigned index;
    if (focus_on && draw < focus_percent) return key_near(focus_key, focus_length);
    if (known_key.size() == 0 || $urandom_range(99) < random_key_percent) return random_key();
    index = $urandom_range(known_key.size() - 1);
    return key_near(known_key[index], known_length[index]);
  endfunction

  // Point part of the port's keys at the route a command concerns
  function automatic void focus(ref_key_t key, int unsigned length);
    focus_on = 1'b1;
    focus_key = key;
    focus_length = length;
  endfunction

  function automatic bit lookups_pending();
    return presenting || lkp_queue.size() != 0;
  endfunction

  // Drive in the middle of each cycle; the monitor samples at the rising edge
  always @(negedge clk) begin : lookup_driver
    if (presenting && last_accept == cycle - 1) presenting = 1'b0;
    if (!presenting) begin
      if (lkp_queue.size() != 0) begin
        presented  = lkp_queue.pop_front();
        presenting = 1'b1;
      end else if (lkp_mode != LkpOff && lkp_budget != 0) begin
        if (lkp_mode == LkpGaps && gap_left == 0 && $urandom_range(99) < gap_percent) begin
          gap_left = $urandom_range(gap_max, 1);
        end
        if (gap_left != 0) begin
          gap_left--;
        end else begin
          presented  = next_key();
          presenting = 1'b1;
          if (lkp_budget > 0) lkp_budget--;
        end
      end
    end
    lkp_valid = presenting;
    lkp_key   = KeyWidth'(presenting ? presented : random_key());
  end

  // ------------------------------------------------------------------
  // APB master
  // ------------------------------------------------------------------

  semaphore    apb_lock = new(1);
  longint      apb_access_cycle = -1;
  logic [31:0] apb_rdata;
  logic        apb_slverr;
  bit          apb_aborted;

  function automatic bit at_negedge();
    real phase = $realtime / Period;
    return clk == 1'b0 && phase == $floor(phase) && $realtime > 0.0;
  endfunction

  // One transfer; with setup_at, its setup phase is that cycle. A reset during
  // the transfer abandons it.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit slverr,
                              input longint setup_at = -1);
    int unsigned resets = reset_count;
    apb_lock.get();
    if (!at_negedge()) @(negedge clk);
    if (setup_at >= 0 && setup_at < cycle) begin
      fail($sformatf("APB setup pinned to cycle %0d, now %0d", setup_at, cycle));
    end
    while (setup_at > cycle) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : $urandom;
    pstrb   = 4'($urandom);
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    apb_aborted = 1'b0;
    if (apb_access_cycle != cycle - 1) begin
      if (reset_count == resets && rst_n === 1'b1) begin
        fail($sformatf("no completed access for the transfer to 0x%03h", addr));
      end
      apb_aborted = 1'b1;
    end
    rdata   = apb_rdata;
    slverr  = apb_slverr;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    apb_lock.put();
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input longint setup_at = -1);
    logic [31:0] rdata;
    bit slverr;
    apb_transfer(1'b1, addr, data, rdata, slverr, setup_at);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input longint setup_at = -1);
    bit slverr;
    apb_transfer(1'b0, addr, '0, data, slverr, setup_at);
  endtask

  task automatic apb_write_status(input logic [11:0] addr, input logic [31:0] data,
                                  output bit slverr, input longint setup_at = -1);
    logic [31:0] rdata;
    apb_transfer(1'b1, addr, data, rdata, slverr, setup_at);
  endtask

  // ------------------------------------------------------------------
  // Monitor
  // ------------------------------------------------------------------

  typedef struct {
    longint      at;
    ref_key_t    key;
    ref_answer_t exact;
    bit          window;
    int unsigned window_id;
    ref_answer_t old_answer;
    ref_answer_t new_answer;
  } expect_t;

  expect_t     expect_queue[$];
  bit          rst_at_start = 1'b0;
  bit          reset_before = 1'b0;
  bit          trace = 1'b0;
  logic        ready_mid;

  // Ready in the middle of the cycle; a ready from a register holds all cycle
  always @(negedge clk) begin : ready_sampler
    #(HalfPeriod / 4);
    ready_mid = lkp_ready;
  end

  function automatic void monitor_reset(bit low_at_edge);
    if (lkp_ready !== 1'b0) fail("lkp_ready_o high in reset");
    if (rsp_valid !== 1'b0) fail("rsp_valid_o high in reset");
    if (pslverr !== 1'b0) fail("pslverr_o high in reset");
    if (irq !== 1'b0) fail("irq_o high in reset");
    if (low_at_edge && pready !== 1'b0) fail("pready_o high in reset");
    model.reset();
    order.reset();
    registers_reset();
    expect_queue.delete();
    window_switched.delete();
    cmd_active = 1'b0;
    cmd_done = Never;
    op_pending = 1'b0;
    clear_apply_at = -1;
    release_cycle = cycle;
    reads_expected = 0;
    reads_base = tcms_salu_enable_probe_pkg::ram_reads;
  endfunction

  function automatic void accept_lookup(ref_key_t key);
    expect_t item;
    item.at = cycle + Latency;
    item.key = key;
    item.exact = order.lookup(key);
    item.window = 1'b0;
    item.window_id = cmd_window;
    reads_expected += order.lookup_reads(key);
    if (cmd_active && cmd_op == OpClear && cycle == cmd_access + 1) begin
      item.window = 1'b1;
      item.old_answer = model.lookup(key);
      item.new_answer = no_answer();
    end else if (cmd_active && cmd_changes && cycle > cmd_access && cycle <= cmd_done) begin
      item.window = 1'b1;
      item.old_answer = model.lookup_before(key);
      item.new_answer = model.lookup(key);
    end
    if (item.window) window_lookups++;
    expect_queue.push_back(item);
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    accepted_total++;
  endfunction

  // Count a checked response in the lookup counters
  function automatic void count_response(ref_answer_t answer);
    due_count(cycle + 1, CntLookups);
    if (!answer.hit) due_count(cycle + 1, CntMisses);
    else if (answer.is_default) due_count(cycle + 1, CntDefaults);
    else due_count(cycle + 1, CntHits);
  endfunction

  function automatic void monitor_response();
    expect_t item;
    ref_answer_t seen;
    string where;
    if (expect_queue.size() == 0 || expect_queue[0].at != cycle) begin
      if (rsp_valid !== 1'b0) fail("rsp_valid_o high with no response due");
      return;
    end
    item = expect_queue.pop_front();
    responses_total++;
    where = $sformatf("response to key %s accepted in cycle %0d", key_text(item.key),
                      cycle - Latency);
    if (rsp_valid !== 1'b1) begin
      fail($sformatf("no %s", where));
      count_response(item.exact);
      return;
    end
    seen.hit = rsp_hit;
    seen.is_default = rsp_default;
    seen.length = rsp_length;
    seen.next_hop = rsp_next_hop;
    if ($isunknown({rsp_hit, rsp_default, rsp_length, rsp_next_hop})) begin
      fail($sformatf("%s has unknown bits", where));
    end else if (!item.window || answer_same(item.old_answer, item.new_answer)) begin
      if (!answer_same(seen, item.exact)) begin
        fail($sformatf("%s: %s, expected %s", where, answer_text(seen), answer_text(item.exact)));
      end
    end else begin
      // Hitless rule: either side, and never back once the new side was seen
      if (answer_same(seen, item.new_answer)) begin
        window_switched[item.window_id] = 1'b1;
        window_new_seen++;
      end else if (answer_same(seen, item.old_answer)) begin
        window_old_seen++;
        if (window_switched.exists(item.window_id)) begin
          fail($sformatf("%s: %s, the route set before the command after a lookup saw it",
                         where, answer_text(seen)));
        end
      end else begin
        fail($sformatf("%s inside a command: %s, expected %s or %s", where, answer_text(seen),
                       answer_text(item.old_answer), answer_text(item.new_answer)));
      end
      if (!answer_same(seen, item.exact)) begin
        fail($sformatf("%s: %s, expected %s by the order of op entry", where, answer_text(seen),
                       answer_text(item.exact)));
      end
    end
    count_response(seen);
  endfunction

  // APB access phase against the register model, and quiet outputs outside it
  function automatic void monitor_apb();
    logic [11:0] word;
    logic [31:0] first;
    logic [31:0] second;
    bit expected_error;
    bit access = psel === 1'b1 && penable === 1'b1;
    if (!access) begin
      if (prdata !== '0) fail($sformatf("prdata_o is 0x%08h outside a read access", prdata));
      if (pslverr !== 1'b0) fail("pslverr_o high outside an access");
      return;
    end
    if (pready !== 1'b1) begin
      fail($sformatf("pready_o low in the access to 0x%03h", paddr));
      return;
    end
    word = {paddr[11:2], 2'b00};
    if (pwrite) begin
      if (prdata !== '0) fail($sformatf("prdata_o is 0x%08h in a write access", prdata));
      expected_error = reg_write_effect(word, pwdata, cycle);
    end else begin
      expected_error = !reg_read_expect(word, cycle, first, second);
      if (prdata !== first && prdata !== second) begin
        if (first == second) begin
          fail($sformatf("read of 0x%03h is 0x%08h, expected 0x%08h", paddr, prdata, first));
        end else begin
          fail($sformatf("read of 0x%03h is 0x%08h, expected 0x%08h or 0x%08h", paddr, prdata,
                         first, second));
        end
      end
    end
    if (pslverr !== expected_error) begin
      fail($sformatf("pslverr_o is %b in the %s of 0x%03h (data 0x%08h), expected %b", pslverr,
                     pwrite ? "write" : "read", paddr, pwdata, expected_error));
    end
    if (trace) begin
      note($sformatf("APB %s 0x%03h 0x%08h slverr %b", pwrite ? "write" : "read", paddr,
                     pwrite ? pwdata : prdata, pslverr));
    end
    apb_access_cycle = cycle;
    last_apb_access = cycle;
    apb_rdata = prdata;
    apb_slverr = pslverr;
    apb_transfers++;
  endfunction

  // Register updates at the end of the cycle
  function automatic void end_of_cycle();
    due_t item = due_at(cycle + 1);
    if (due.exists(cycle + 1)) due.delete(cycle + 1);
    for (int unsigned k = 0; k < CounterCount; k++) begin
      if (counter_clear_now[k]) counters[k] = '0;
      else if (item.inc[k]) counters[k] = counters[k] + 1;
    end
    int_status = (int_status & ~w1c_now) | item.int_set;
    if (item.result_set) result_reg = item.result;
    if (write_now) begin
      case (write_word_now)
        RegIntEnable:  int_enable = write_data_now[IntBits-1:0];
        RegUpdateWait: update_wait = write_data_now[7:0];
        RegKeyLo:      key_lo = write_data_now;
        RegKeyHi:      key_hi = (KeyWidth > 32) ? write_data_now : '0;
        RegLength:     length_reg = write_data_now[6:0];
        RegNextHop:    next_hop_reg = write_data_now[15:0];
        default:       ;
      endcase
    end
    counter_clear_now = '0;
    w1c_now = '0;
    write_now = 1'b0;
    if (clear_apply_at == cycle) begin
      model.clear();
      order.clear();
      clear_apply_at = -1;
    end
    if (cmd_active && cmd_done <= cycle) begin
      cmd_active = 1'b0;
      last_done = cmd_done;
    end
  endfunction

  // Port meters: the cycle irq_o rose, and acceptance to response
  longint          irq_rose_at = -1;
  logic            irq_before = 1'b0;
  bit              latency_on = 1'b0;
  longint          latency_accepts[$];
  longint unsigned latency_count = 0;
  longint          latency_min = Never;
  longint          latency_max = 0;

  function automatic void port_meters(bit accepted);
    longint delay;
    if (irq === 1'b1 && irq_before !== 1'b1) irq_rose_at = cycle;
    irq_before = irq;
    if (!latency_on) return;
    if (rsp_valid === 1'b1 && latency_accepts.size() != 0) begin
      delay = cycle - latency_accepts.pop_front();
      latency_count++;
      if (delay < latency_min) latency_min = delay;
      if (delay > latency_max) latency_max = delay;
    end
    if (accepted) latency_accepts.push_back(cycle);
  endfunction

  always @(posedge clk) begin : monitor
    bit reset_now;
    bit accepted;
    bit expected_ready;
    reset_now = rst_n !== 1'b1 || rst_at_start !== 1'b1;
    edge_in_reset = rst_n !== 1'b1;
    rst_at_start = rst_n;
    if (reset_now) begin
      if (!reset_before) reset_count++;
      reset_before = 1'b1;
      monitor_reset(rst_n !== 1'b1);
    end else begin
      reset_before = 1'b0;

      // Ready against the engine's timing
      expected_ready = ready_expected(cycle);
      if (lkp_ready !== expected_ready) begin
        fail($sformatf("lkp_ready_o is %b, expected %b", lkp_ready, expected_ready));
      end
      if (lkp_ready !== ready_mid) fail("lkp_ready_o changed inside a cycle");
      if (lkp_ready !== 1'b1) ready_low_total++;
      if (clear_sweep(cycle)) clear_low_total++;
      if (lkp_valid !== 1'b1) valid_low_total++;
      accepted = lkp_valid === 1'b1 && lkp_ready === 1'b1;

      // Engine op entry, in a cycle without an accepted lookup
      if (op_pending && cycle >= op_from) begin
        if (cycle >= op_from + cmd_wait + 1) begin
          if (accepted) fail("a lookup was accepted in a bubble");
          op_enter(cycle, 1'b1);
        end else if (!accepted) begin
          op_enter(cycle, 1'b0);
        end
      end
      if (accepted) accept_lookup(ref_key_t'(lkp_key));
      if (trace) begin
        note($sformatf("valid %b ready %b accepted %b rsp %b op pending %b from %0d busy %b",
                       lkp_valid, lkp_ready, accepted, rsp_valid, op_pending, op_from,
                       status_busy(cycle)));
      end

      port_meters(accepted);
      monitor_response();
      monitor_apb();
      if (irq !== |(int_status & int_enable)) begin
        fail($sformatf("irq_o is %b, INT_STATUS 0x%02h, INT_ENABLE 0x%02h", irq, int_status,
                       int_enable));
      end
      end_of_cycle();
    end
    cycle++;
  end

  // No RAM, register or clock-gate enable at a clock edge in reset. A netlist
  // has no wrappers to probe, so its own reset check watches the tiles and gates.
`ifndef TCMS_LPM_NETLIST
  longint unsigned levels_before = 0;
  always @(negedge clk) begin : reset_enables
    longint unsigned levels;
    levels = tcms_salu_enable_probe_pkg::all_levels();
    if (edge_in_reset && levels != levels_before && cycle > 1) begin
      fail($sformatf("%0d enables at a clock edge in reset", levels - levels_before));
    end
    levels_before = levels;
  end
`endif

  // ------------------------------------------------------------------
  // Test helpers
  // ------------------------------------------------------------------

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until a cycle has started, in its middle
  task automatic wait_until(longint at);
    if (!at_negedge()) @(negedge clk);
    while (cycle < at) @(negedge clk);
  endtask

  // Reset for a number of cycles; returns at the release, in the middle of cycle 0
  longint released_at = 0;

  task automatic reset_release(int unsigned cycles = ResetCycles, bit early = 1'b0);
    if (early) begin
      @(posedge clk);
      #(HalfPeriod / 4);
      rst_n = 1'b0;
      repeat (cycles + 1) @(negedge clk);
    end else begin
      if (!at_negedge()) @(negedge clk);
      rst_n = 1'b0;
      repeat (cycles) @(negedge clk);
    end
    rst_n = 1'b1;
    released_at = cycle;
  endtask

  // Wait until commands are taken after the clear
  task automatic wait_ready();
    wait_until(release_cycle + ClearRows + Latency + 1);
  endtask

  task automatic reset_and_wait(int unsigned cycles = ResetCycles);
    reset_release(cycles);
    @(negedge clk);
    wait_ready();
  endtask

  // Lookups on the port drained and checked
  task automatic wait_lookups_done();
    int unsigned limit = WaitLimit;
    lkp_mode = LkpOff;
    while (limit != 0 && (lookups_pending() || expect_queue.size() != 0 ||
                          cycle <= last_accept + longint'(Latency) + 1)) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("lookups never drained");
  endtask

  task automatic wait_command_done();
    int unsigned limit = WaitLimit;
    while (cmd_active && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("the command never completed");
  endtask

  // Nothing in flight and every count landed
  task automatic wait_quiet();
    wait_lookups_done();
    wait_command_done();
    wait_cycles(2);
  endtask

  // Operand registers, written only when they change
  task automatic set_operands(ref_key_t key, int unsigned length, int unsigned next_hop,
                              bit with_length, bit with_hop);
    key = key & KeyMask;
    if (key[31:0] != key_lo) apb_write(RegKeyLo, key[31:0]);
    if (KeyWidth > 32 && key[63:32] != key_hi) apb_write(RegKeyHi, key[63:32]);
    if (with_length && 7'(length) != length_reg) apb_write(RegLength, length);
    if (with_hop && 16'(next_hop) != next_hop_reg) apb_write(RegNextHop, next_hop);
  endtask

  // Send a command; the model checks pslverr and starts it
  task automatic cmd_send(input int unsigned op, input ref_key_t key, input int unsigned length,
                          input int unsigned next_hop, output bit refused,
                          input longint setup_at = -1);
    set_operands(key, length, next_hop, op >= OpInsert && op <= OpFind, op == OpInsert);
    apb_write_status(RegCmd, op, refused, setup_at);
  endtask

  // Send, wait for completion, read RESULT; returns the model's result
  task automatic cmd_run(input int unsigned op, input ref_key_t key, input int unsigned length,
                         input int unsigned next_hop, output ref_result_t result);
    bit refused;
    logic [31:0] value;
    cmd_send(op, key, length, next_hop, refused);
    result = cmd_result;
    if (refused || apb_aborted) begin
      if (!apb_aborted) fail($sformatf("command %0d refused", op));
      result.code = REF_NONE;
      return;
    end
    wait_command_done();
    apb_read(RegResult, value);
  endtask

  // Poll STATUS until BUSY reads 0
  task automatic cmd_poll_done();
    logic [31:0] status;
    int unsigned limit = WaitLimit;
    do begin
      apb_read(RegStatus, status);
      limit--;
    end while (status[1] === 1'b1 && limit != 0);
    if (limit == 0) fail("STATUS.BUSY never fell");
  endtask

  task automatic route_insert(input ref_key_t key, input int unsigned length,
                              input int unsigned next_hop, output ref_result_t result);
    cmd_run(OpInsert, key, length, next_hop, result);
    if (result.code == REF_ADDED) remember_route(key, length);
  endtask

  task automatic route_delete(input ref_key_t key, input int unsigned length,
                              output ref_result_t result);
    cmd_run(OpDelete, key, length, 0, result);
  endtask

  task automatic route_find(input ref_key_t key, input int unsigned length,
                            output ref_result_t result);
    cmd_run(OpFind, key, length, 0, result);
  endtask

  task automatic route_lookup(input ref_key_t key, output ref_result_t result);
    cmd_run(OpLookup, key, 0, 0, result);
  endtask

  task automatic table_clear();
    ref_result_t result;
    cmd_run(OpClear, 0, 0, 0, result);
  endtask

  // Range write; returns 1 when refused
  task automatic range_set(input int unsigned level, input int unsigned first,
                           input int unsigned count, output bit refused);
    apb_write_status(12'(RegRange + 4 * level), {19'd0, 5'(count), 3'd0, 5'(first)}, refused);
  endtask

  // ------------------------------------------------------------------
  // Route sets
  // ------------------------------------------------------------------

  // Lengths of real tables: IPv4 mostly /24, IPv6 mostly /48 and /64
  function automatic int unsigned realistic_length();
    int unsigned draw = $urandom_range(99);
    if (KeyWidth == 64) begin
      if (draw < 35) return 48;
      if (draw < 70) return 64;
      if (draw < 78) return 32;
      if (draw < 90) return $urandom_range(47, 33);
      return $urandom_range(63, 49);
    end
    if (KeyWidth == 32) begin
      if (draw < 55) return 24;
      if (draw < 63) return 16;
      if (draw < 66) return 8;
      if (draw < 78) return $urandom_range(23, 17);
      if (draw < 84) return $urandom_range(15, 9);
      if (draw < 95) return $urandom_range(31, 25);
      return 32;
    end
    return $urandom_range(KeyWidth, 1);
  endfunction

  // A new route: nested under a known route, a sibling in its node, or fresh
  int unsigned nest_percent = 35;
  int unsigned sibling_percent = 15;

  function automatic void realistic_route(output ref_key_t key, output int unsigned length);
    int unsigned draw = $urandom_range(99);
    int unsigned index;
    length = realistic_length();
    key = random_key();
    if (known_key.size() == 0) return;
    index = $urandom_range(known_key.size() - 1);
    if (draw < nest_percent && known_length[index] < length) begin
      key = vary_below(known_key[index], known_length[index]);
    end else if (draw < nest_percent + sibling_percent && known_length[index] != 0) begin
      length = known_length[index];
      key = vary_below(known_key[index], 4 * ((length - 1) / 4));
    end
  endfunction

  // Load routes with the port idle or busy as the test left it
  task automatic load_routes(int unsigned count, bit with_default = 1'b1);
    ref_key_t key;
    int unsigned length;
    ref_result_t result;
    int unsigned added = 0;
    if (with_default) route_insert(0, 0, $urandom_range(16'hFFFF), result);
    for (int unsigned i = 0; i < count; i++) begin
      realistic_route(key, length);
      route_insert(key, length, $urandom_range(16'hFFFF), result);
      if (result.code == REF_ADDED) added++;
    end
    note($sformatf("loaded %0d routes (%0d added), %0d stored", count, added, model.routes()));
  endtask

  // ------------------------------------------------------------------
  // End-of-test checks
  // ------------------------------------------------------------------

  // Every count, range, counter and status register, checked by the monitor
  task automatic read_counts();
    logic [31:0] value;
    apb_read(RegStatus, value);
    apb_read(RegRoutes, value);
    for (int unsigned j = 0; j < Levels; j++) apb_read(12'(RegNodes + 4 * j), value);
    for (int unsigned s = 0; s < Segments; s++) apb_read(12'(RegSegmentNodes + 4 * s), value);
    for (int unsigned j = DirectLevels; j < Levels; j++) apb_read(12'(RegRange + 4 * j), value);
    for (int unsigned k = 0; k < CounterCount; k++) apb_read(12'(RegCounters + 4 * k), value);
    apb_read(RegIntStatus, value);
    apb_read(RegResult, value);
  endtask

  // FIND every stored route
  task automatic find_sweep();
    ref_key_t key;
    int unsigned length;
    int unsigned next_hop;
    int unsigned stored = model.stored_count();
    ref_result_t result;
    int unsigned errors_before = errors;
    note($sformatf("FIND of every stored route: %0d", stored));
    for (int unsigned i = 0; i < stored; i++) begin
      model.stored_at(i, key, length, next_hop);
      route_find(key, length, result);
      if (result.code != REF_FOUND || result.next_hop != next_hop) begin
        fail($sformatf("model: stored route %s/%0d not found by FIND", key_text(key), length));
      end
      if (errors > errors_before + 10) begin
        fail("FIND sweep stopped after repeated mismatches");
        break;
      end
    end
  endtask

  // RAM wrapper reads against the read rule
  task automatic check_reads(string where);
`ifdef TCMS_LPM_NETLIST
    note($sformatf("RAM wrapper reads%s: not counted, because a netlist has no wrapper probes",
                   where));
`else
    longint unsigned seen = tcms_salu_enable_probe_pkg::ram_reads - reads_base;
    note($sformatf("RAM wrapper reads%s: %0d, expected %0d", where, seen, reads_expected));
    if (seen != reads_expected) begin
      fail($sformatf("RAM wrapper reads%s are %0d, expected %0d by the read rule", where, seen,
                     reads_expected));
    end
`endif
  endtask

  task automatic finish_checks();
    focus_on = 1'b0;
    wait_quiet();
    read_counts();
    check_reads(" before the sweep");
    find_sweep();
    wait_quiet();
    read_counts();
    check_reads(" at the end");
    note($sformatf(
         "%0d lookups accepted, %0d responses checked at %0d cycles, %0d in command windows (%0d old, %0d new), %0d commands, %0d refused, %0d bubbles, %0d APB transfers",
         accepted_total, responses_total, Latency, window_lookups, window_old_seen,
         window_new_seen, commands_total, refusals_total, bubbles_total, apb_transfers));
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  bit          test_go = 1'b0;
  bit          test_end = 1'b0;
  bit          test_taken = 1'b0;
  int unsigned start_reset_cycles = ResetCycles;

  // Each test runs in its own process, started by name
  `define TCMS_LPM_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_taken = 1'b1; \
      CALL; \
      test_end = 1'b1; \
    end \
  end

  `include "tb_tcms_lpm_basic.svh"
  `include "tb_tcms_lpm_random.svh"
  `include "tb_tcms_lpm_resets.svh"
  `include "tb_tcms_lpm_review.svh"
  `include "tb_tcms_lpm_targets.svh"

  // Name check once every test process has looked at it
  initial begin
    wait (test_go);
    #1ps;
    if (!test_taken) begin
      fail($sformatf("unknown test %s", test_name));
      test_end = 1'b1;
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lpm_smoke";
    test_en = $test$plusargs("test_en");
    trace = $test$plusargs("trace");
    void'($value$plusargs("start_reset=%d", start_reset_cycles));
    note($sformatf(
         "test %s: key width %0d, %0d levels (%0d direct), %0d segments of %0d entries, %0d route entries, test_en %b",
         test_name, KeyWidth, Levels, DirectLevels, Segments, SegmentEntries, RouteEntries,
         test_en));
    #(HalfPeriod / 2) rst_n = 1'b0;
    reset_and_wait(start_reset_cycles);
    test_go = 1'b1;
    wait (test_end);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d failures)", test_name, errors);
    $finish;
  end

endmodule

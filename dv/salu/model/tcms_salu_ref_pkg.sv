// Stateful stage reference model

package tcms_salu_ref_pkg;

  import tcms_salu_cfg_pkg::*;
  import tcms_salu_ref_alu_pkg::*;

  // Build figures
  localparam int unsigned WordsLog2 = $clog2(Words);
  localparam int unsigned IndexWidth = WordsLog2 + 6;
  localparam int unsigned Latency = 6;
  localparam logic [31:0] BlockId = 32'h53414C55;
  localparam logic [31:0] BlockParams = {
    4'd0, 4'(Programs), 4'd0, 4'(Latency), 3'd0, 5'(IndexWidth), 3'd0, 5'(WordsLog2)
  };
  localparam int unsigned CpuWaitReset = 16;

  // Register offsets
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegParams = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegCmd = 12'h00C;
  localparam bit [11:0] RegIntStatus = 12'h010;
  localparam bit [11:0] RegIntEnable = 12'h014;
  localparam bit [11:0] RegCpuWait = 12'h018;
  localparam bit [11:0] RegCpuAddr = 12'h01C;
  localparam bit [11:0] RegFillCount = 12'h020;
  localparam bit [11:0] RegWdataLo = 12'h024;
  localparam bit [11:0] RegWdataHi = 12'h028;
  localparam bit [11:0] RegRdataLo = 12'h02C;
  localparam bit [11:0] RegRdataHi = 12'h030;
  localparam bit [11:0] RegRequests = 12'h040;
  localparam bit [11:0] RegRamReads = 12'h044;
  localparam bit [11:0] RegRamWrites = 12'h048;
  localparam bit [11:0] RegErrors = 12'h04C;
  localparam bit [11:0] RegBubbles = 12'h050;
  localparam bit [11:0] RegStage = 12'h080;
  localparam bit [11:0] RegProgBase = 12'h100;
  localparam int unsigned ProgStride = 'h40;

  // Command codes
  localparam bit [2:0] OpNone = 3'd0;
  localparam bit [2:0] OpApply = 3'd1;
  localparam bit [2:0] OpRead = 3'd2;
  localparam bit [2:0] OpWrite = 3'd3;
  localparam bit [2:0] OpReadClear = 3'd4;
  localparam bit [2:0] OpFill = 3'd5;

  // Interrupt bits
  localparam int unsigned IntReqError = 0;
  localparam int unsigned IntApplyRefused = 1;
  localparam int unsigned IntCmdRefused = 2;
  localparam int unsigned IntCpuDone = 3;

  // Counters in register order
  localparam int unsigned CountRequests = 0;
  localparam int unsigned CountReads = 1;
  localparam int unsigned CountWrites = 2;
  localparam int unsigned CountErrors = 3;
  localparam int unsigned CountBubbles = 4;
  localparam int unsigned Counters = 5;

  // Defined bits of the staging words, in offset order
  localparam bit [31:0] StageMask[RefStageRegs] = '{
      32'h01FF_FFFF,
      32'h03FF_03FF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_3FFF,
      32'h0000_007F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  // Kinds of ops in the pipeline
  typedef enum int {
    OpKindRequest,
    OpKindRead,
    OpKindWrite,
    OpKindReadClear,
    OpKindFill
  } op_kind_e;

  // Response of one request
  typedef struct {
    bit        error;
    bit [31:0] result;
    bit [3:0]  pred;
  } ref_rsp_t;

  // Outcome of one APB access
  typedef struct {
    bit        slverr;
    bit [31:0] rdata;
    bit        rdata_exact;
    bit [31:0] rdata_low;
    bit [31:0] rdata_high;
    bit        apply;
    bit        apply_refused;
    bit        apply_moves;
    bit        command;
    bit        command_refused;
    string     what;
  } ref_apb_t;

  // Op as the memory rules see it
  typedef struct {
    bit          valid;
    longint      entry;
    bit          source;
    bit          known_word;
    bit          request;
    int unsigned word;
    int unsigned offset;
    int unsigned bits;
  } ref_slot_t;

  // Counter with a window of uncertainty: events are certain once their
  // deadline has passed, and possible from the moment they are known
  class ref_counter;
    longint unsigned certain;
    longint unsigned possible;
    longint unsigned lifetime;
    longint unsigned held;
    longint unsigned due[longint];

    function new();
      reset();
    endfunction

    // Reset: the count since reset goes too
    function void reset();
      clear();
      lifetime = 0;
    endfunction

    function void clear();
      certain = 0;
      possible = 0;
      held = 0;
      due.delete();
    endfunction

    function void add(longint deadline, int unsigned count = 1);
      if (count == 0) return;
      possible += count;
      lifetime += count;
      if (due.exists(deadline)) due[deadline] += count;
      else due[deadline] = count;
    endfunction

    // Event of a command whose completion cycle is not known yet
    function void hold();
      held++;
      possible++;
      lifetime++;
    endfunction

    // The command completes in this cycle
    function void release_held(longint deadline);
      if (held == 0) return;
      if (due.exists(deadline)) due[deadline] += held;
      else due[deadline] = held;
      held = 0;
    endfunction

    // Count every event whose deadline is at or before this cycle
    function void advance(longint now);
      longint key;
      while (due.first(
          key
      )) begin
        if (key > now) break;
        certain += due[key];
        due.delete(key);
      end
    endfunction

    // A clear in mid-traffic: pending events may have been counted before it
    // and lost, or may come after it
    function void clear_write();
      certain  = 0;
      possible = 0;
      foreach (due[key]) begin
        possible += due[key];
      end
      possible += held;
      held = 0;
      due.delete();
    endfunction

    function bit exact();
      return due.num() == 0 && held == 0 && certain == possible;
    endfunction
  endclass

  // The stage, one op at a time
  class tcms_salu_ref;

    // Array, absent words are 0
    bit [63:0] mem[int unsigned];

    // Programs and staging words
    bit [31:0] stage[RefStageRegs];
    bit [31:0] table_regs[Programs][RefStageRegs];
    ref_prog_t programs[Programs];

    // Plain registers
    bit [3:0] int_status;
    bit [3:0] int_enable;
    bit [3:0] int_events[longint];
    bit [3:0] int_clear_now;
    bit [7:0] cpu_wait;
    bit [15:0] cpu_addr;
    bit [15:0] fill_count;
    bit [31:0] wdata_lo;
    bit [31:0] wdata_hi;
    bit [63:0] rdata;
    bit [63:0] rdata_next;
    longint rdata_from;

    // Clear after reset
    bit clear_known;
    longint clear_done;
    longint first_cycle;

    // Command in progress
    bit cmd_active;
    op_kind_e cmd_kind;
    int unsigned cmd_next_addr;
    int unsigned cmd_words_left;
    bit [63:0] cmd_data;
    bit [7:0] cmd_wait;
    longint cmd_access;
    longint word_pending_from;
    bit cmd_last_entered;
    longint cmd_done;

    // Ready windows
    longint apply_block_until;
    longint bubble_cycle;

    // Counters
    ref_counter counters[Counters];
    longint unsigned requests_total;

    // Memory rules: recent ops by entry cycle, and the write still open
    ref_slot_t recent[4];
    bit pending_valid;
    longint pending_entry;
    int unsigned pending_word;
    bit pending_change;
    bit pending_cpu;
    longint pending_deadline;

    // Statistics
    longint unsigned ops_requests;
    longint unsigned ops_errors;
    longint unsigned ops_cpu_words;
    longint unsigned bubbles_taken;

    function new();
      for (int unsigned c = 0; c < Counters; c++) counters[c] = new();
      reset();
    endfunction

    // Reset value of every register; the array reads 0 after the clear
    function void reset();
      mem.delete();
      foreach (stage[r]) stage[r] = '0;
      for (int unsigned p = 0; p < Programs; p++) begin
        for (int unsigned r = 0; r < RefStageRegs; r++) table_regs[p][r] = '0;
        programs[p] = ref_prog_reset();
      end
      int_status = '0;
      int_enable = '0;
      int_events.delete();
      int_clear_now = '0;
      cpu_wait = 8'(CpuWaitReset);
      cpu_addr = '0;
      fill_count = '0;
      wdata_lo = '0;
      wdata_hi = '0;
      rdata = '0;
      rdata_next = '0;
      rdata_from = -1;
      clear_known = 1'b0;
      clear_done = 0;
      first_cycle = 0;
      cmd_active = 1'b0;
      cmd_last_entered = 1'b0;
      cmd_done = 0;
      apply_block_until = -1;
      bubble_cycle = -1;
      for (int unsigned c = 0; c < Counters; c++) counters[c].reset();
      requests_total = 0;
      foreach (recent[s]) recent[s].valid = 1'b0;
      pending_valid = 1'b0;
    endfunction

    // First cycle with the reset released
    function void start(longint cycle);
      first_cycle = cycle;
    endfunction

    // The clear has finished from this cycle on
    function void set_clear_done(longint cycle);
      clear_known = 1'b1;
      clear_done  = cycle;
    endfunction

    function bit status_ready(longint cycle);
      return clear_known && cycle >= clear_done;
    endfunction

    function bit status_busy(longint cycle);
      if (!cmd_active) return 1'b0;
      if (cycle <= cmd_access) return 1'b0;
      return !(cmd_last_entered && cycle >= cmd_done);
    endfunction

    // Array access
    function bit [63:0] word_at(int unsigned addr);
      return mem.exists(addr) ? mem[addr] : 64'd0;
    endfunction

    function void word_put(int unsigned addr, bit [63:0] value);
      if (value == 64'd0) begin
        if (mem.exists(addr)) mem.delete(addr);
      end else begin
        mem[addr] = value;
      end
    endfunction

    // Counter event with its deadline; a CPU word's events fall due when its
    // command completes
    function void count_event(int unsigned counter, bit cpu, longint deadline);
      if (!cpu) begin
        counters[counter].add(deadline);
      end else if (cmd_last_entered) begin
        counters[counter].add(cmd_done);
      end else begin
        counters[counter].hold();
      end
    endfunction

    // Interrupt event seen in one cycle, set from the next
    function void int_event(longint cycle, int unsigned bit_index);
      if (int_events.exists(cycle)) int_events[cycle][bit_index] = 1'b1;
      else int_events[cycle] = 4'(1 << bit_index);
    endfunction

    // Close the open write: the op entering now either inherits it or it is written
    function void close_write(longint entry, bit access_request, int unsigned word);
      if (!pending_valid) return;
      if (access_request && pending_entry == entry - 1 && word == pending_word) begin
        pending_valid = 1'b0;
        return;
      end
      if (pending_change) count_event(CountWrites, pending_cpu, pending_deadline);
      pending_valid = 1'b0;
    endfunction

    // Whether an op of these properties reads the SRAM
    function bit reads_sram(longint entry, bit request, int unsigned word, int unsigned offset,
                            int unsigned bits);
      foreach (recent[s]) begin
        longint distance;
        if (!recent[s].valid) continue;
        distance = entry - recent[s].entry;
        if (distance < 1 || distance > 3) continue;
        if (recent[s].word != word) continue;
        if (recent[s].source && (distance == 2 || distance == 3)) return 1'b0;
        if (distance == 1 && recent[s].known_word) return 1'b0;
        if (distance == 1 && request && recent[s].request && recent[s].offset == offset &&
            recent[s].bits == bits)
          return 1'b0;
      end
      return 1'b1;
    endfunction

    // Record an op in the history of the memory rules
    function void remember(longint entry, bit source, bit known_word, bit request,
                           int unsigned word, int unsigned offset, int unsigned bits);
      int unsigned slot = int'(entry & 3);
      recent[slot].valid = 1'b1;
      recent[slot].entry = entry;
      recent[slot].source = source;
      recent[slot].known_word = known_word;
      recent[slot].request = request;
      recent[slot].word = word;
      recent[slot].offset = offset;
      recent[slot].bits = bits;
    endfunction

    // An op that makes no access still takes its cycle
    function void forget(longint entry);
      recent[int'(entry&3)].valid = 1'b0;
    endfunction

    // A request accepted in this cycle, with the fields in force at acceptance
    function ref_rsp_t request(longint cycle, int unsigned prog, longint unsigned index,
                               bit [31:0] a, bit [31:0] b);
      ref_rsp_t rsp;
      ref_prog_t fields;
      ref_outcome_t outcome;
      longint entry = cycle + 1;
      longint deadline = cycle + Latency + 1;
      int unsigned addr;
      int unsigned offset;
      int unsigned bits;
      bit [63:0] old_word;
      bit [63:0] new_word;
      bit [31:0] lo;
      bit [31:0] hi;
      bit inherited;

      ops_requests++;
      requests_total++;
      fields = (prog < Programs) ? programs[prog] : ref_prog_reset();

      // Error: no access, no read, no write
      if (!fields.enable || !ref_in_region(fields, index)) begin
        close_write(entry, 1'b0, 0);
        forget(entry);
        ops_errors++;
        counters[CountErrors].add(deadline);
        int_event(cycle + Latency, IntReqError);
        rsp.error  = 1'b1;
        rsp.result = '0;
        rsp.pred   = '0;
        return rsp;
      end

      addr = int'(ref_entry_word(fields, index));
      offset = ref_entry_offset(fields, index);
      bits = ref_entry_bits(fields.width);

      // Read and inherited change before the history moves on
      inherited = pending_valid && pending_entry == entry - 1 && pending_word == addr &&
          pending_change;
      if (reads_sram(entry, 1'b1, addr, offset, bits)) counters[CountReads].add(deadline);
      close_write(entry, 1'b1, addr);

      // Action
      old_word = word_at(addr);
      ref_get_entry(fields, old_word, offset, lo, hi);
      outcome  = ref_execute(fields, lo, hi, a, b);
      new_word = ref_put_entry(fields, old_word, offset, outcome.new_lo, outcome.new_hi);
      word_put(addr, new_word);

      // Open write of this request
      pending_valid = 1'b1;
      pending_entry = entry;
      pending_word = addr;
      pending_change = inherited || (new_word != old_word);
      pending_cpu = 1'b0;
      pending_deadline = deadline;
      remember(entry, 1'b1, 1'b0, 1'b1, addr, offset, bits);

      rsp.error  = 1'b0;
      rsp.result = outcome.result;
      rsp.pred   = outcome.pred;
      return rsp;
    endfunction

    // Nothing enters in this cycle
    function void idle_entry(longint entry);
      close_write(entry, 1'b0, 0);
      forget(entry);
    endfunction

    // Command pending and the cycle from which its next word is pending
    function bit word_pending(longint cycle);
      return cmd_active && !cmd_last_entered && word_pending_from <= cycle;
    endfunction

    // The next word of the command enters in this cycle
    function void cpu_enter(longint entry);
      int unsigned addr = cmd_next_addr;
      bit [63:0] old_word = word_at(addr);
      bit [63:0] new_word = old_word;
      bit known_word = (cmd_kind != OpKindRead);
      bit source = known_word;
      bit reads = (cmd_kind == OpKindRead || cmd_kind == OpKindReadClear);

      ops_cpu_words++;
      if (reads && reads_sram(entry, 1'b0, addr, 0, 64)) count_event(CountReads, 1'b1, 0);
      close_write(entry, 1'b0, addr);

      case (cmd_kind)
        OpKindWrite, OpKindFill: new_word = cmd_data;
        OpKindReadClear: new_word = '0;
        default: new_word = old_word;
      endcase
      word_put(addr, new_word);

      // Read data of the last word
      if (reads) rdata_next = old_word;

      if (source) begin
        pending_valid = 1'b1;
        pending_entry = entry;
        pending_word = addr;
        pending_change = (cmd_kind != OpKindReadClear) || (new_word != old_word);
        pending_cpu = 1'b1;
        pending_deadline = 0;
      end
      remember(entry, source, known_word, 1'b0, addr, 0, 64);

      // Next word or completion
      cmd_next_addr++;
      cmd_words_left--;
      word_pending_from = entry;
      if (cmd_words_left == 0) begin
        cmd_last_entered = 1'b1;
        cmd_done = entry + 5;
        for (int unsigned c = 0; c < Counters; c++) counters[c].release_held(cmd_done);
        int_event(entry + 4, IntCpuDone);
        if (reads) rdata_from = entry + 5;
      end
    endfunction

    // Cycle of a CPU bubble; the next word is pending and every cycle since
    // it became pending had an acceptance. CPU_WAIT counts as it was in the
    // command's access cycle.
    function bit bubble_in(longint cycle);
      return word_pending(cycle) && cycle == word_pending_from + longint'(cmd_wait);
    endfunction

    // One cycle: the op that enters in the next cycle and the bubble ahead
    function void step(longint cycle, bit accepted, bit bubble_now);
      if (bubble_now) begin
        bubbles_taken++;
        count_event(CountBubbles, 1'b1, 0);
      end
      if (accepted) counters[CountRequests].add(cycle + 1);
      if (!accepted) begin
        if (word_pending(cycle)) cpu_enter(cycle + 1);
        else idle_entry(cycle + 1);
      end
    endfunction

    function bit apply_window(longint cycle);
      return cycle <= apply_block_until;
    endfunction

    // Expected req_ready_o
    function bit ready_expected(longint cycle);
      return status_ready(cycle) && !apply_window(cycle) && !bubble_in(cycle);
    endfunction

    function bit irq(longint cycle);
      return (int_status & int_enable) != '0;
    endfunction

    // End of a cycle: interrupt bits, read data and counters for the next
    function void finish_cycle(longint cycle);
      bit [3:0] events = '0;
      if (int_events.exists(cycle)) begin
        events = int_events[cycle];
        int_events.delete(cycle);
      end
      int_status = (int_status & ~int_clear_now) | events;
      int_clear_now = '0;
      if (rdata_from == cycle + 1) rdata = rdata_next;
      for (int unsigned c = 0; c < Counters; c++) counters[c].advance(cycle + 1);
    endfunction

    // Region check of an APPLY against the array and the other programs
    function bit region_legal(int unsigned prog, ref_prog_t fields);
      longint unsigned first = fields.base;
      longint unsigned last = first + ref_region_words(fields);
      if (last > Words) return 1'b0;
      for (int unsigned p = 0; p < Programs; p++) begin
        longint unsigned other_first;
        longint unsigned other_last;
        if (p == prog || !programs[p].enable) continue;
        if (programs[p].width == fields.width) continue;
        other_first = programs[p].base;
        other_last  = other_first + ref_region_words(programs[p]);
        if (first < other_last && other_first < last) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Reason for refusing an APPLY, empty when it is accepted
    function string apply_refusal(int unsigned prog, ref_prog_t fields);
      if (prog >= Programs) return "no such program";
      if (!fields.enable) return "";
      if (!ref_prog_codes_legal(fields, IndexWidth)) return "reserved code or size";
      if (!region_legal(prog, fields)) return "region";
      return "";
    endfunction

    // Reason for refusing a command, empty when it is accepted
    function string command_refusal(longint cycle, bit [2:0] op);
      if (op > OpFill) return "reserved op";
      if (!status_ready(cycle)) return "not ready";
      if (status_busy(cycle)) return "busy";
      if (cpu_addr >= Words) return "address";
      if (op == OpFill && (fill_count == 0 || int'(cpu_addr) + int'(fill_count) > Words))
        return "count";
      return "";
    endfunction

    function ref_prog_t staged();
      return ref_prog_from_regs(stage[0], stage[1], stage[2], stage[3], stage[4], stage[5],
                                stage[6], stage[7], stage[8]);
    endfunction

    // Write of CMD
    function void command(longint cycle, bit [31:0] data, ref ref_apb_t out);
      bit [2:0] op = data[2:0];
      int unsigned prog = data[6:4];
      string reason;
      ref_prog_t fields;

      if (op == OpNone) begin
        out.what = "CMD none";
        return;
      end

      // APPLY at the boundary of this cycle
      if (op == OpApply) begin
        out.apply = 1'b1;
        fields = staged();
        reason = apply_refusal(prog, fields);
        if (reason != "") begin
          out.slverr = 1'b1;
          out.apply_refused = 1'b1;
          out.what = $sformatf("APPLY %0d refused (%s)", prog, reason);
          int_event(cycle, IntApplyRefused);
          return;
        end
        out.apply_moves = fields.enable && (!programs[prog].enable ||
            fields.width != programs[prog].width || fields.size_log2 != programs[prog].size_log2 ||
            fields.base != programs[prog].base);
        programs[prog] = fields;
        foreach (stage[r]) table_regs[prog][r] = stage[r];
        if (out.apply_moves) apply_block_until = cycle + 3;
        out.what = $sformatf("APPLY %0d%s", prog, out.apply_moves ? " moving its region" : "");
        return;
      end

      // CPU command
      out.command = 1'b1;
      reason = command_refusal(cycle, op);
      if (reason != "") begin
        out.slverr = 1'b1;
        out.command_refused = 1'b1;
        out.what = $sformatf("command %0d refused (%s)", op, reason);
        int_event(cycle, IntCmdRefused);
        return;
      end
      cmd_active = 1'b1;
      case (op)
        OpRead: cmd_kind = OpKindRead;
        OpWrite: cmd_kind = OpKindWrite;
        OpReadClear: cmd_kind = OpKindReadClear;
        default: cmd_kind = OpKindFill;
      endcase
      cmd_next_addr = cpu_addr;
      cmd_words_left = (op == OpFill) ? fill_count : 1;
      cmd_data = {wdata_hi, wdata_lo};
      cmd_wait = cpu_wait;
      cmd_access = cycle;
      word_pending_from = cycle + 1;
      cmd_last_entered = 1'b0;
      out.what = $sformatf("command %0d at 0x%0h", op, cpu_addr);
    endfunction

    function int counter_of(bit [11:0] word);
      case (word)
        RegRequests: return CountRequests;
        RegRamReads: return CountReads;
        RegRamWrites: return CountWrites;
        RegErrors: return CountErrors;
        RegBubbles: return CountBubbles;
        default: return -1;
      endcase
    endfunction

    // Program register index of an address, or -1
    function int prog_reg_of(bit [11:0] word, output int prog);
      int unsigned offset;
      prog = -1;
      if (word >= RegStage && word < RegStage + 4 * RefStageRegs) begin
        return (word - RegStage) / 4;
      end
      if (word < RegProgBase) return -1;
      offset = word - RegProgBase;
      if (offset / ProgStride >= Programs) return -1;
      if (offset % ProgStride >= 4 * RefStageRegs) return -1;
      prog = offset / ProgStride;
      return (offset % ProgStride) / 4;
    endfunction

    // One APB access phase
    function ref_apb_t apb(longint cycle, bit write, bit [11:0] addr, bit [31:0] wdata);
      ref_apb_t out;
      bit [11:0] word = {addr[11:2], 2'b00};
      int counter = counter_of(word);
      int prog;
      int prog_reg;

      out.slverr = 1'b0;
      out.rdata = '0;
      out.rdata_exact = 1'b1;
      out.apply = 1'b0;
      out.apply_refused = 1'b0;
      out.apply_moves = 1'b0;
      out.command = 1'b0;
      out.command_refused = 1'b0;
      out.what = "";
      prog_reg = prog_reg_of(word, prog);

      // Counters
      if (counter >= 0) begin
        if (write) begin
          if (counter == CountRequests) counters[counter].clear();
          else counters[counter].clear_write();
          out.what = "counter clear";
        end else if (counter == CountRequests) begin
          out.rdata = 32'(counters[counter].certain);
        end else begin
          out.rdata_exact = counters[counter].exact();
          out.rdata = 32'(counters[counter].certain);
          out.rdata_low = 32'(counters[counter].certain);
          out.rdata_high = 32'(counters[counter].possible);
        end
        return out;
      end

      // Program registers
      if (prog_reg >= 0) begin
        if (prog < 0) begin
          if (write) stage[prog_reg] = wdata & StageMask[prog_reg];
          else out.rdata = stage[prog_reg];
        end else if (!write) begin
          out.rdata = table_regs[prog][prog_reg];
        end
        return out;
      end

      case (word)
        RegId: out.rdata = write ? '0 : BlockId;
        RegParams: out.rdata = write ? '0 : BlockParams;
        RegStatus: out.rdata = write ? '0 : {30'd0, status_busy(cycle), status_ready(cycle)};
        RegCmd: if (write) command(cycle, wdata, out);
        RegIntStatus: begin
          if (write) int_clear_now = wdata[3:0];
          else out.rdata = {28'd0, int_status};
        end
        RegIntEnable: begin
          if (write) int_enable = wdata[3:0];
          else out.rdata = {28'd0, int_enable};
        end
        RegCpuWait: begin
          if (write) cpu_wait = wdata[7:0];
          else out.rdata = {24'd0, cpu_wait};
        end
        RegCpuAddr: begin
          if (write) cpu_addr = wdata[15:0];
          else out.rdata = {16'd0, cpu_addr};
        end
        RegFillCount: begin
          if (write) fill_count = wdata[15:0];
          else out.rdata = {16'd0, fill_count};
        end
        RegWdataLo: begin
          if (write) wdata_lo = wdata;
          else out.rdata = wdata_lo;
        end
        RegWdataHi: begin
          if (write) wdata_hi = wdata;
          else out.rdata = wdata_hi;
        end
        RegRdataLo: out.rdata = write ? '0 : rdata[31:0];
        RegRdataHi: out.rdata = write ? '0 : rdata[63:32];
        default: begin
          out.slverr = 1'b1;
          out.what   = "unmapped";
        end
      endcase
      return out;
    endfunction

    // Counter value when every event has fallen due
    function bit [31:0] counter_value(int unsigned counter);
      return 32'(counters[counter].possible);
    endfunction

  endclass

endpackage

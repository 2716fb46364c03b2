// Target tests of the measured figures

  localparam longint unsigned TargetRequests = 64'd1_000_000;
  localparam int unsigned TargetIdleAfter = 16;
  localparam int unsigned TargetIdleCycles = 256;
  localparam int unsigned TargetIdleLongCycles = 20000;
  localparam real TargetZipfSkew = 1.1;
  localparam longint unsigned TargetRankMultiplier = 64'h9E37_79B9_7F4A_7C15;
  localparam int unsigned TargetCpuWaitSlack = 64;
  localparam longint unsigned TargetQuietTail = 20000;

  // Drive the probe's free-running clock
  assign tcms_salu_enable_probe_pkg::free_clk = clk;

  // ------------------------------------------------------------------
  // Request sources
  // ------------------------------------------------------------------

  // Random programs from a list, indices uniform or Zipf over each region
  class target_source extends req_source;
    longint unsigned left;
    bit              endless;
    bit              zipf;
    int unsigned     progs    [       $];
    int unsigned     size_log2[Programs];
    longint unsigned offset   [Programs];
    real             cdf      [Programs] [];

    function new(bit zipf_indices);
      zipf = zipf_indices;
      left = 0;
      endless = 1'b0;
    endfunction

    // Add a program and its region size; Zipf ranks are spread over the
    // region by an odd multiplier, so the hot entries land on scattered words
    function void add(int unsigned prog, int unsigned entries_log2);
      longint unsigned entries = longint'(1) << entries_log2;
      real sum = 0.0;
      progs.push_back(prog);
      size_log2[prog] = entries_log2;
      offset[prog] = {$urandom, $urandom};
      if (!zipf) return;
      cdf[prog] = new[entries];
      for (longint unsigned rank = 0; rank < entries; rank++) begin
        sum += 1.0 / (real'(rank + 1) ** TargetZipfSkew);
        cdf[prog][rank] = sum;
      end
    endfunction

    function longint unsigned pick_index(int unsigned prog);
      longint unsigned entries = longint'(1) << size_log2[prog];
      longint unsigned low = 0;
      longint unsigned high = entries - 1;
      longint unsigned rank;
      real draw;
      if (!zipf) return {$urandom, $urandom} & (entries - 1);
      draw = (real'($urandom) + 0.5) / 4294967296.0 * cdf[prog][entries-1];
      while (low < high) begin
        longint unsigned middle = (low + high) / 2;
        if (cdf[prog][middle] >= draw) high = middle;
        else low = middle + 1;
      end
      rank = low;
      return (rank * TargetRankMultiplier + offset[prog]) & (entries - 1);
    endfunction

    virtual function bit next(output req_item_t item);
      int unsigned prog;
      if (!endless && left == 0) return 1'b0;
      if (!endless) left--;
      prog = progs[$urandom_range(progs.size()-1)];
      item.idle = 1'b0;
      item.at = -1;
      item.prog = prog;
      item.index = pick_index(prog);
      item.a = $urandom;
      item.b = $urandom;
      return 1'b1;
    endfunction
  endclass

  // ------------------------------------------------------------------
  // Port monitor: acceptance run, latency and the memory rules
  // ------------------------------------------------------------------

  // Op in the history of the memory rules
  typedef struct {
    longint      entry;
    bit          source;
    bit          known_word;
    bit          request;
    int unsigned word;
    int unsigned offset;
    int unsigned bits;
  } target_op_t;

  longint                 target_cycle = 0;
  bit                     target_watch = 1'b0;
  longint                 target_first = -1;
  longint                 target_last = -1;
  longint unsigned        target_accepts = 0;
  longint unsigned        target_ready_low = 0;
  longint unsigned        target_valid_low = 0;
  longint unsigned        target_ready_low_run = 0;
  longint unsigned        target_valid_low_run = 0;
  longint                 target_accept_times       [       $];
  bit                     target_windows            [longint];
  longint unsigned        target_low_in_windows = 0;
  longint unsigned        target_responses = 0;
  longint unsigned        target_latency_faults = 0;

  // Independent count of the memory rules, from the ports and the commands issued
  bit                     target_rules_on = 1'b0;
  ref_prog_t              target_progs              [Programs];
  bit              [63:0] target_mem                [int unsigned];
  target_op_t             target_history            [       $];
  longint unsigned        target_rule_reads = 0;
  longint unsigned        target_rule_writes = 0;
  bit                     target_open = 1'b0;
  longint                 target_open_entry;
  int unsigned            target_open_word;
  bit                     target_open_change;
  bit                     target_cmd_on = 1'b0;
  bit              [ 2:0] target_cmd_op;
  int unsigned            target_cmd_addr;
  int unsigned            target_cmd_left;
  bit              [63:0] target_cmd_data;
  longint                 target_cmd_from;

  // Rule cases met by the workload
  longint unsigned        target_cases              [string];

  function automatic void target_case(string name);
    if (target_cases.exists(name)) target_cases[name]++;
    else target_cases[name] = 1;
  endfunction

  function automatic void target_rules_reset();
    target_cases.delete();
    target_mem.delete();
    target_history.delete();
    target_rule_reads = 0;
    target_rule_writes = 0;
    target_open = 1'b0;
    target_cmd_on = 1'b0;
  endfunction

  function automatic bit [63:0] target_word(int unsigned addr);
    return target_mem.exists(addr) ? target_mem[addr] : 64'd0;
  endfunction

  // Read rule: sources at distance 2 or 3, known words and same-field requests at 1
  function automatic bit target_reads(longint entry, bit request, int unsigned word,
                                      int unsigned offset, int unsigned bits);
    foreach (target_history[i]) begin
      longint distance = entry - target_history[i].entry;
      if (distance < 1 || distance > 3 || target_history[i].word != word) continue;
      if (target_history[i].source && distance >= 2) begin
        target_case($sformatf("no read, source at distance %0d", distance));
        return 1'b0;
      end
      if (distance == 1 && target_history[i].known_word) begin
        target_case("no read, known word at distance 1");
        return 1'b0;
      end
      if (distance == 1 && request && target_history[i].request &&
target_history[i].offset == offset && target_history[i].bits == bits) begin
        target_case("no read, same field at distance 1");
        return 1'b0;
      end
      if (distance == 1 && request && target_history[i].request) begin
        target_case("read, other field of the word at distance 1");
      end
    end
    if (!request) target_case("read by a CPU op");
    return 1'b1;
  endfunction

  function automatic void target_remember(longint entry, bit source, bit known_word, bit request,
                                          int unsigned word, int unsigned offset,
                                          int unsigned bits);
    target_op_t op;
    while (target_history.size() != 0 && entry - target_history[0].entry > 3) begin
      void'(target_history.pop_front());
    end
    op.entry = entry;
    op.source = source;
    op.known_word = known_word;
    op.request = request;
    op.word = word;
    op.offset = offset;
    op.bits = bits;
    target_history.push_back(op);
  endfunction

  // Write rule: the open change is written unless a request on its word follows at once
  function automatic bit target_close(longint entry, bit access_request, int unsigned word);
    bit inherited = 1'b0;
    if (!target_open) return 1'b0;
    if (access_request && target_open_entry == entry - 1 && target_open_word == word) begin
      inherited = target_open_change;
      target_case(inherited ? "no write, change inherited" : "no write, no change to inherit");
    end else if (target_open_change) begin
      target_rule_writes++;
    end else begin
      target_case("no write, no change");
    end
    target_open = 1'b0;
    return inherited;
  endfunction

  function automatic void target_open_write(longint entry, int unsigned word, bit change);
    target_open = 1'b1;
    target_open_entry = entry;
    target_open_word = word;
    target_open_change = change;
  endfunction

  function automatic void target_rule_request(longint entry, int unsigned prog,
                                              longint unsigned index, bit [31:0] a, bit [31:0] b);
    ref_prog_t           fields = target_progs[prog];
    ref_outcome_t        outcome;
    int unsigned         word;
    int unsigned         offset;
    int unsigned         bits;
    bit           [63:0] old_word;
    bit           [63:0] new_word;
    bit           [31:0] lo;
    bit           [31:0] hi;
    bit                  inherited;

    // An error makes no access
    if (!fields.enable || !ref_in_region(fields, index)) begin
      void'(target_close(entry, 1'b0, 0));
      return;
    end
    word   = int'(ref_entry_word(fields, index));
    offset = ref_entry_offset(fields, index);
    bits   = ref_entry_bits(fields.width);
    if (target_reads(entry, 1'b1, word, offset, bits)) target_rule_reads++;
    inherited = target_close(entry, 1'b1, word);
    old_word  = target_word(word);
    ref_get_entry(fields, old_word, offset, lo, hi);
    outcome = ref_execute(fields, lo, hi, a, b);
    new_word = ref_put_entry(fields, old_word, offset, outcome.new_lo, outcome.new_hi);
    target_mem[word] = new_word;
    target_open_write(entry, word, inherited || new_word != old_word);
    target_remember(entry, 1'b1, 1'b0, 1'b1, word, offset, bits);
  endfunction

  function automatic void target_rule_cpu(longint entry);
    int unsigned addr = target_cmd_addr;
    bit [63:0] old_word = target_word(addr);
    bit [63:0] new_word = old_word;
    bit reads = target_cmd_op == OpRead || target_cmd_op == OpReadClear;
    bit known_word = target_cmd_op != OpRead;

    if (target_open && target_open_entry == entry - 1 && target_open_word == addr) begin
      target_case("CPU op at distance 1 after a source on its word");
    end
    if (reads && target_reads(entry, 1'b0, addr, 0, 64)) target_rule_reads++;
    void'(target_close(entry, 1'b0, addr));
    if (target_cmd_op == OpWrite || target_cmd_op == OpFill) new_word = target_cmd_data;
    if (target_cmd_op == OpReadClear) new_word = 64'd0;
    if (target_cmd_op == OpReadClear && old_word == 64'd0)
      target_case("read-and-clear of a zero word");
    target_mem[addr] = new_word;
    if (known_word) begin
      target_open_write(entry, addr, target_cmd_op != OpReadClear || new_word != old_word);
    end
    target_remember(entry, known_word, known_word, 1'b0, addr, 0, 64);

    // Next word pending from this entry
    target_cmd_addr++;
    target_cmd_left--;
    target_cmd_from = entry;
    if (target_cmd_left == 0) target_cmd_on = 1'b0;
  endfunction

  always @(posedge clk) begin : target_monitor
    bit accepted;
    longint at;
    if (rst_n !== 1'b1) begin
      target_accept_times.delete();
      target_rules_on = 1'b0;
    end else begin
      accepted = req_valid === 1'b1 && req_ready === 1'b1;
      if (accepted) target_accept_times.push_back(target_cycle);

      // Acceptance run
      if (target_watch) begin
        if (accepted) begin
          if (target_first < 0) target_first = target_cycle;
          target_last = target_cycle;
          target_accepts++;
          target_ready_low_run = target_ready_low;
          target_valid_low_run = target_valid_low;
        end else if (target_first >= 0) begin
          if (req_valid !== 1'b1) target_valid_low++;
          else target_ready_low++;
          if (req_ready !== 1'b1 && target_windows.exists(target_cycle)) target_low_in_windows++;
        end
      end

      // Latency of every response
      if (rsp_valid === 1'b1) begin
        if (target_accept_times.size() == 0) begin
          target_latency_faults++;
          fail("latency: response with no request accepted");
        end else begin
          at = target_accept_times.pop_front();
          target_responses++;
          if (target_cycle - at != Latency) begin
            target_latency_faults++;
            fail($sformatf(
                 "latency: response %0d cycles after acceptance, expected %0d",
                 target_cycle - at,
                 Latency
                 ));
          end
        end
      end
      while (target_accept_times.size() != 0 && target_cycle - target_accept_times[0] >= Latency) begin
        at = target_accept_times.pop_front();
        target_latency_faults++;
        fail($sformatf(
             "latency: no response in cycle %0d to the request accepted in cycle %0d",
             at + Latency,
             at
             ));
      end

      // Op entering in the next cycle
      if (target_rules_on) begin
        if (accepted) begin
          target_rule_request(target_cycle + 1, req_prog, req_index, req_a, req_b);
        end else if (target_cmd_on && target_cmd_from <= target_cycle) begin
          target_rule_cpu(target_cycle + 1);
        end else begin
          void'(target_close(target_cycle + 1, 1'b0, 0));
        end
      end
    end
    target_cycle++;
  end

  // ------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------

  // Load a program and keep its fields for the rule count; a refusal fails
  task automatic target_load(int unsigned number, ref_prog_t prog);
    bit refused;
    stage_program(prog);
    apply_program(number, refused);
    if (refused) begin
      fail($sformatf(
           "APPLY of program %0d refused: %s (%s)", number, apb_expected.what, ref_prog_string(prog)
           ));
    end else begin
      target_progs[number] = prog;
    end
  endtask

  function automatic ref_prog_t target_random_prog(bit [2:0] width, int unsigned base,
                                                   int unsigned size_log2);
    ref_prog_t prog = ref_random_action();
    prog.width = width;
    prog.base = 16'(base);
    prog.size_log2 = 5'(size_log2);
    return prog;
  endfunction

  // Start an acceptance run
  task automatic target_run_start();
    target_watch = 1'b1;
    target_first = -1;
    target_last = -1;
    target_accepts = 0;
    target_ready_low = 0;
    target_valid_low = 0;
    target_ready_low_run = 0;
    target_valid_low_run = 0;
  endtask

  // Requests per cycle of the run; fails unless every cycle of the run accepted
  task automatic target_run_check(string label, longint unsigned expected);
    longint unsigned span;
    real rate;
    target_watch = 1'b0;
    span = (target_first < 0) ? 0 : longint'(target_last - target_first + 1);
    rate = (span == 0) ? 0.0 : real'(target_accepts) / real'(span);
    note($sformatf(
         "%s: %0d requests accepted over %0d cycles (cycles %0d to %0d), %.6f requests per cycle, ready low in %0d and valid low in %0d of them",
         label,
         target_accepts,
         span,
         target_first,
         target_last,
         rate,
         target_ready_low_run,
         target_valid_low_run
         ));
    check_equal({label, ": accepted requests"}, target_accepts, expected);
    check_equal({label, ": cycles with req_valid_i low in the run"}, target_valid_low_run, 0);
    if (target_accepts != span) begin
      fail($sformatf("%s: %.6f requests per cycle, required 1", label, rate));
    end
  endtask

  // Stop the rule count with the stage quiet, and compare every count
  task automatic target_counts_check(
      string label, longint unsigned probe_reads_base, longint unsigned probe_writes_base,
      longint unsigned model_reads_base, longint unsigned model_writes_base,
      output bit [31:0] reads, output bit [31:0] writes);
    longint unsigned probe_reads;
    longint unsigned probe_writes;
    longint unsigned model_reads;
    longint unsigned model_writes;
    wait_quiet();
    wait_cycles(2);
    target_rules_on = 1'b0;
    apb_read(RegRamReads, reads);
    apb_read(RegRamWrites, writes);
    probe_reads  = tcms_salu_enable_probe_pkg::ram_reads - probe_reads_base;
    probe_writes = tcms_salu_enable_probe_pkg::ram_writes - probe_writes_base;
    model_reads  = model.counters[CountReads].lifetime - model_reads_base;
    model_writes = model.counters[CountWrites].lifetime - model_writes_base;
    note($sformatf(
         "%s: reads RAM_READS %0d, wrapper %0d, rules %0d (model %0d); writes RAM_WRITES %0d, wrapper %0d, rules %0d (model %0d)",
         label,
         reads,
         probe_reads,
         target_rule_reads,
         model_reads,
         writes,
         probe_writes,
         target_rule_writes,
         model_writes
         ));
    check_equal({label, ": RAM_READS against the rules"}, reads, target_rule_reads);
    check_equal({label, ": wrapper reads against the rules"}, probe_reads, target_rule_reads);
    check_equal({label, ": RAM_WRITES against the rules"}, writes, target_rule_writes);
    check_equal({label, ": wrapper writes against the rules"}, probe_writes, target_rule_writes);
    check_equal({label, ": model reads against the rules"}, model_reads, target_rule_reads);
    check_equal({label, ": model writes against the rules"}, model_writes, target_rule_writes);
  endtask

  // Every rule case must have been met
  task automatic target_cases_check(string label);
    string needed[$] = '{
        "no read, source at distance 2",
        "no read, source at distance 3",
        "no read, known word at distance 1",
        "no read, same field at distance 1",
        "read, other field of the word at distance 1",
        "read by a CPU op",
        "no write, change inherited",
        "no write, no change to inherit",
        "no write, no change",
        "read-and-clear of a zero word",
        "CPU op at distance 1 after a source on its word"
    };
    foreach (target_cases[name]) note($sformatf("%s: %s: %0d", label, name, target_cases[name]));
    foreach (needed[i]) begin
      if (!target_cases.exists(needed[i]))
        fail($sformatf("%s: case never met: %s", label, needed[i]));
    end
  endtask

  // Latency summary of the test so far
  task automatic target_latency_check(string label);
    note($sformatf(
         "%s: %0d responses, every one checked at %0d cycles; %0d latency faults",
         label,
         target_responses,
         Latency,
         target_latency_faults
         ));
    if (target_latency_faults != 0) fail($sformatf("%s: latency not exactly %0d", label, Latency));
  endtask

  // ------------------------------------------------------------------
  // Requests per cycle, random programs and Zipf indices over the array
  // ------------------------------------------------------------------

  task automatic test_target_throughput_zipf();
    target_source zipf_source = new(1'b1);
    int unsigned quarter = Words / 4;
    int unsigned quarter_log2 = $clog2(Words) - 2;
    longint unsigned requests = TargetRequests;
    longint unsigned next_note = 100000;
    logic [31:0] value;
    longint unsigned probe_reads_base;
    longint unsigned probe_writes_base;
    longint unsigned model_reads_base;
    longint unsigned model_writes_base;
    bit [31:0] reads;
    bit [31:0] writes;
    ref_prog_t prog;
    void'($value$plusargs("target_requests=%d", requests));

    // Regions of every width covering the whole array, and overlapping
    // programs of the same widths with other actions
    prog = target_random_prog(RefWidth64, 0, quarter_log2);
    target_load(0, prog);
    prog = target_random_prog(RefWidth32, quarter, quarter_log2 + 1);
    target_load(1, prog);
    prog = target_random_prog(RefWidth16, 2 * quarter, quarter_log2 + 2);
    target_load(2, prog);
    prog = target_random_prog(RefWidth8, 3 * quarter, quarter_log2 - 1 + 3);
    target_load(3, prog);
    prog = target_random_prog(RefWidth1, 3 * quarter + quarter / 2, quarter_log2 - 1 + 6);
    target_load(4, prog);
    prog = target_random_prog(RefWidth64, 0, quarter_log2);
    target_load(5, prog);
    prog = target_random_prog(RefWidth32, quarter, quarter_log2);
    target_load(6, prog);
    prog = target_random_prog(RefWidth8, 3 * quarter, quarter_log2 - 1 + 2);
    target_load(7, prog);
    apb_read(RegParams, value);
    note($sformatf("latency: PARAMS gives L = %0d, required at most 8", value[19:16]));
    check_equal("PARAMS L", value[19:16], Latency);
    if (value[19:16] > 8) fail("latency: L above 8");
    for (int unsigned p = 0; p < Programs; p++) begin
      zipf_source.add(p, target_progs[p].size_log2);
      note($sformatf("program %0d: %s", p, ref_prog_string(target_progs[p])));
    end
    wait_quiet();
    apb_write(RegRamReads, 0);
    apb_write(RegRamWrites, 0);
    wait_cycles(2);
    probe_reads_base  = tcms_salu_enable_probe_pkg::ram_reads;
    probe_writes_base = tcms_salu_enable_probe_pkg::ram_writes;
    model_reads_base  = model.counters[CountReads].lifetime;
    model_writes_base = model.counters[CountWrites].lifetime;
    target_rules_reset();
    target_rules_on = 1'b1;

    // One run with req_valid_i high throughout
    note($sformatf("throughput: %0d requests, Zipf %.1f indices", requests, TargetZipfSkew));
    zipf_source.left = requests;
    target_run_start();
    source = zipf_source;
    while (zipf_source.left != 0 || requests_pending()) begin
      wait_cycles(1000);
      if (target_accepts >= next_note) begin
        note($sformatf("throughput: %0d requests accepted", target_accepts));
        next_note += 100000;
      end
    end
    source = null;
    target_counts_check("throughput, Zipf indices", probe_reads_base, probe_writes_base,
                        model_reads_base, model_writes_base, reads, writes);
    note($sformatf(
         "throughput, Zipf indices: %.3f reads and %.3f writes per request",
         real'(reads) / real'(requests),
         real'(writes) / real'(requests)
         ));
    target_run_check("throughput, Zipf indices", requests);
    target_latency_check("throughput, Zipf indices");
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_target_throughput_zipf", test_target_throughput_zipf())

  // ------------------------------------------------------------------
  // Requests per cycle with CPU commands and APPLYs in the run
  // ------------------------------------------------------------------

  // The run loses exactly its bubbles and three cycles per region-moving APPLY
  task automatic test_target_throughput_mixed();
    target_source zipf_source = new(1'b1);
    int unsigned quarter = Words / 4;
    int unsigned quarter_log2 = $clog2(Words) - 2;
    longint unsigned requests = TargetRequests;
    longint unsigned probe_reads_base;
    longint unsigned probe_writes_base;
    longint unsigned model_reads_base;
    longint unsigned model_writes_base;
    longint unsigned span;
    longint unsigned low_outside;
    bit [31:0] reads;
    bit [31:0] writes;
    logic [31:0] bubbles;
    int unsigned moves = 0;
    int unsigned keeps = 0;
    int unsigned commands = 0;
    bit run_done = 1'b0;
    ref_prog_t prog;
    void'($value$plusargs("target_requests=%d", requests));

    // Programs 0 to 4 over the whole array; program 5 moves inside the 8-bit
    // area. Commands and APPLYs stop well before the last request, so that
    // every bubble and window falls inside the run.
    prog = target_random_prog(RefWidth64, 0, quarter_log2);
    target_load(0, prog);
    prog = target_random_prog(RefWidth32, quarter, quarter_log2 + 1);
    target_load(1, prog);
    prog = target_random_prog(RefWidth16, 2 * quarter, quarter_log2 + 2);
    target_load(2, prog);
    prog = target_random_prog(RefWidth8, 3 * quarter, quarter_log2 - 1 + 3);
    target_load(3, prog);
    prog = target_random_prog(RefWidth1, 3 * quarter + quarter / 2, quarter_log2 - 1 + 6);
    target_load(4, prog);
    prog = target_random_prog(RefWidth8, 3 * quarter, quarter_log2 - 2 + 3);
    target_load(5, prog);
    for (int unsigned p = 0; p < 6; p++) zipf_source.add(p, target_progs[p].size_log2);
    wait_quiet();
    apb_write(RegRamReads, 0);
    apb_write(RegRamWrites, 0);
    apb_write(RegBubbles, 0);
    wait_cycles(2);
    probe_reads_base  = tcms_salu_enable_probe_pkg::ram_reads;
    probe_writes_base = tcms_salu_enable_probe_pkg::ram_writes;
    model_reads_base  = model.counters[CountReads].lifetime;
    model_writes_base = model.counters[CountWrites].lifetime;
    target_rules_reset();
    target_rules_on = 1'b1;
    target_windows.delete();
    target_low_in_windows = 0;

    note($sformatf("throughput with commands and APPLYs: %0d requests", requests));
    zipf_source.left = requests;
    target_run_start();
    source = zipf_source;
    fork
      begin
        while (zipf_source.left != 0 || requests_pending()) wait_cycles(1000);
        run_done = 1'b1;
      end

      // CPU commands on random words, each with its own CPU_WAIT
      begin
        bit [2:0] choices[4] = '{OpRead, OpWrite, OpReadClear, OpFill};
        int unsigned waits[5] = '{0, 1, 3, 16, 255};
        wait_cycles(200);
        while (zipf_source.left > TargetQuietTail) begin
          bit [2:0] op = choices[$urandom_range(3)];
          int unsigned count = (op == OpFill) ? $urandom_range(8, 1) : 1;
          apb_write(RegCpuWait, waits[$urandom_range(4)]);
          target_command(op, $urandom_range(Words - count), {$urandom, $urandom}, count);
          commands++;
          wait_cycles($urandom_range(2000, 200));
        end
      end

      // APPLYs: program 5 moves between two bases, program 0 changes its action only
      begin
        wait_cycles(500);
        while (zipf_source.left > TargetQuietTail) begin
          if ($urandom_range(1) == 0) begin
            prog = target_progs[5];
            prog.base = 16'((prog.base == 3 * quarter) ? 3 * quarter + quarter / 4 : 3 * quarter);
            target_load(5, prog);
            for (int unsigned i = 1; i <= 3; i++) target_windows[apb_access_cycle+i] = 1'b1;
            moves++;
          end else begin
            prog = target_random_prog(RefWidth64, 0, quarter_log2);
            target_load(0, prog);
            keeps++;
          end
          wait_cycles($urandom_range(3000, 300));
        end
      end
    join
    source = null;
    target_counts_check("throughput with commands and APPLYs", probe_reads_base, probe_writes_base,
                        model_reads_base, model_writes_base, reads, writes);
    apb_read(RegBubbles, bubbles);
    target_watch = 1'b0;
    span = longint'(target_last - target_first + 1);
    note($sformatf(
         "throughput with commands and APPLYs: %0d requests over %0d cycles, %.6f requests per cycle; ready low in %0d cycles against %0d bubbles and %0d region-moving APPLYs (%0d other APPLYs, %0d commands)",
         target_accepts,
         span,
         real'(target_accepts) / real'(span),
         target_ready_low_run,
         bubbles,
         moves,
         keeps,
         commands
         ));
    check_equal("throughput with commands and APPLYs: accepted requests", target_accepts, requests);
    check_equal("throughput with commands and APPLYs: cycles with req_valid_i low",
                target_valid_low_run, 0);
    // Every window cycle is low, and every other low cycle is a bubble. A
    // bubble can fall on the first cycle of a window, and then both count.
    low_outside = target_ready_low_run - target_low_in_windows;
    note($sformatf(
         "throughput with commands and APPLYs: %0d low cycles in APPLY windows, %0d outside, %0d bubbles in windows",
         target_low_in_windows,
         low_outside,
         longint'(bubbles) - longint'(low_outside)
         ));
    check_equal("throughput with commands and APPLYs: low cycles in APPLY windows",
                target_low_in_windows, 3 * moves);
    if (low_outside > bubbles || longint'(bubbles) - longint'(low_outside) > moves) begin
      fail($sformatf(
           "throughput with commands and APPLYs: %0d low cycles outside APPLY windows against %0d bubbles",
           low_outside,
           bubbles
           ));
    end
    check_equal("throughput with commands and APPLYs: cycles of the run", span,
                target_accepts + target_ready_low_run);
    target_latency_check("throughput with commands and APPLYs");
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_target_throughput_mixed", test_target_throughput_mixed())

  // ------------------------------------------------------------------
  // Requests per cycle, reads and writes on one entry
  // ------------------------------------------------------------------

  // One entry, or with +target_programs=2 two programs of one region taking
  // turns on it, or with +target_fields=2 two entries of one word taking turns
  task automatic test_target_one_entry();
    longint unsigned requests = TargetRequests;
    longint unsigned probe_reads_base;
    longint unsigned probe_writes_base;
    longint unsigned model_reads_base;
    longint unsigned model_writes_base;
    int unsigned base = $urandom_range(Words - 16);
    int unsigned index[2];
    int unsigned offset[2];
    int unsigned width = RefWidth64;
    int unsigned programs = 1;
    int unsigned fields = 1;
    int unsigned expected_reads;
    int unsigned v;
    int unsigned word_addr;
    int unsigned bits;
    bit [31:0] lo[2] = '{0, 0};
    bit [31:0] hi = 0;
    bit [63:0] expected = 0;
    bit [31:0] reads;
    bit [31:0] writes;
    bit [31:0] a;
    bit [31:0] b;
    bit [63:0] word;
    ref_prog_t prog;
    void'($value$plusargs("target_requests=%d", requests));
    void'($value$plusargs("target_width=%d", width));
    void'($value$plusargs("target_programs=%d", programs));
    void'($value$plusargs("target_fields=%d", fields));
    if (width == RefWidth64) fields = 1;

    // Program 0: lo adds A, and for 64 bits hi takes the XOR of B
    prog = ref_prog_reset();
    prog.enable = 1'b1;
    prog.width = 3'(width);
    prog.base = 16'(base);
    prog.size_log2 = 5'(4 + ref_entries_log2(3'(width)));
    prog.alu[RefLo1] = '{op: RefOpAdd, sel_a: RefSelLo, sel_b: RefSelA, truth: 4'hF};
    prog.alu[RefHi1] = '{op: RefOpXor, sel_a: RefSelHi, sel_b: RefSelB, truth: 4'hF};
    prog.out_sel = RefOutNewLo;
    prog.out_truth = 4'hF;
    target_load(0, prog);

    // Program 1 on the same region: lo takes the XOR of A, hi adds B
    prog.alu[RefLo1].op = RefOpXor;
    prog.alu[RefHi1].op = RefOpAdd;
    if (programs == 2) target_load(1, prog);
    wait_quiet();

    // Entries: the second one shares the word
    index[0] = $urandom_range((1 << prog.size_log2) - 1);
    index[1] = index[0] ^ 1;
    foreach (index[i]) offset[i] = ref_entry_offset(prog, index[i]);
    word_addr = int'(ref_entry_word(prog, index[0]));
    bits = ref_entry_bits(3'(width));
    v = ref_op_width(3'(width));

    // Counters from zero, then one run
    apb_write(RegRamReads, 0);
    apb_write(RegRamWrites, 0);
    wait_cycles(2);
    probe_reads_base  = tcms_salu_enable_probe_pkg::ram_reads;
    probe_writes_base = tcms_salu_enable_probe_pkg::ram_writes;
    model_reads_base  = model.counters[CountReads].lifetime;
    model_writes_base = model.counters[CountWrites].lifetime;
    target_rules_reset();
    target_rules_on = 1'b1;
    note($sformatf("one entry: %0d requests, %0d-bit entries, word %0d", requests, bits, word_addr
         ));
    note($sformatf(
         "one entry: %0d program(s), %0d entry(ies) from bit %0d", programs, fields, offset[0]));
    target_run_start();
    for (longint unsigned i = 0; i < requests; i++) begin
      int unsigned number = (programs == 2) ? int'(i % 2) : 0;
      int unsigned field = (fields == 2) ? int'(i % 2) : 0;

      // Every request changes its entry: A is never 0 at the operation width
      a = $urandom;
      if (ref_trunc(a, v) == 0) a = a | 32'd1;
      b = $urandom;
      if (number == 0) begin
        lo[field] = ref_trunc(lo[field] + a, v);
        hi ^= b;
      end else begin
        lo[field] = ref_trunc(lo[field] ^ a, v);
        hi += b;
      end
      send(number, index[field], a, b);

      // Keep the queue short without letting it run dry
      if (i % 100000 == 99999) begin
        wait (req_queue.size() < 1000);
        note($sformatf("one entry: %0d requests accepted", target_accepts));
      end
    end
    while (requests_pending()) wait_cycles(100);
    target_counts_check("one entry", probe_reads_base, probe_writes_base, model_reads_base,
                        model_writes_base, reads, writes);
    target_run_check("one entry", requests);
    target_latency_check("one entry");

    // One read and one write; two entries of one word take a second read,
    // because the first request of the second entry has no source at distance 2
    expected_reads = (fields == 2) ? 2 : 1;
    check_equal("one entry: RAM_READS", reads, expected_reads);
    check_equal("one entry: RAM_WRITES", writes, 1);
    check_equal("one entry: wrapper reads",
                tcms_salu_enable_probe_pkg::ram_reads - probe_reads_base, expected_reads);
    check_equal("one entry: wrapper writes",
                tcms_salu_enable_probe_pkg::ram_writes - probe_writes_base, 1);

    // Word value, worked out here without the model
    if (width != RefWidth64) hi = 0;
    for (int unsigned field = 0; field < fields; field++) begin
      expected = ref_put_entry(prog, expected, offset[field], lo[field], hi);
    end
    cpu_read(word_addr, word);
    check_equal("one entry: word", word, expected);
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_target_one_entry", test_target_one_entry())

  // ------------------------------------------------------------------
  // CPU access under full load
  // ------------------------------------------------------------------

  task automatic test_target_cpu_wait();
    int unsigned waits[4] = '{0, 1, 16, 255};
    bit [2:0] ops[4] = '{OpRead, OpWrite, OpReadClear, OpRead};
    target_source traffic = new(1'b0);
    ref_prog_t prog;

    // Traffic on the first 128 words, which the commands also address
    prog = target_random_prog(RefWidth32, 0, 7);
    target_load(0, prog);
    prog = target_random_prog(RefWidth64, 64, 6);
    target_load(1, prog);
    traffic.add(0, 7);
    traffic.add(1, 6);
    apb_write(RegIntEnable, 32'(1 << IntCpuDone));
    wait_quiet();

    foreach (waits[w]) begin
      bit refused;
      longint access;
      longint done = -1;
      longint status_zero = -1;
      int unsigned addr = $urandom_range(127);
      int unsigned bubbles = 0;
      int unsigned valid_low = 0;
      logic [31:0] value;
      int unsigned limit = waits[w] + Latency + 4;

      apb_write(RegCpuWait, waits[w]);
      apb_write(RegBubbles, 0);
      apb_write(RegIntStatus, 32'hF);

      // Full load first, then the command
      traffic.endless = 1'b1;
      source = traffic;
      wait_cycles(20);
      cpu_command(ops[w], addr, {$urandom, $urandom}, 1, refused);
      access = apb_access_cycle;
      if (refused) fail($sformatf("CPU_WAIT %0d: command refused", waits[w]));

      // Bubbles and the end of the command, cycle by cycle from the access cycle
      fork
        begin
          wait_until(access + 1);
          while (cycle <= access + waits[w] + TargetCpuWaitSlack) begin
            if (req_valid !== 1'b1) valid_low++;
            if (req_ready !== 1'b1) bubbles++;
            if (irq === 1'b1) begin
              done = cycle;
              break;
            end
            @(negedge clk);
          end
        end
        begin
          wait_until(access + 1);
          do begin
            apb_read(RegStatus, value);
          end while (value[1] !== 1'b0 && cycle <= access + waits[w] + TargetCpuWaitSlack);
          if (value[1] === 1'b0) status_zero = apb_access_cycle;
        end
      join
      traffic.endless = 1'b0;
      source = null;
      wait_quiet();
      apb_read(RegBubbles, value);
      note($sformatf(
           "CPU_WAIT %0d: %0d bubble(s), BUBBLES reads %0d, STATUS.BUSY reads 0 from %0d cycles after the access cycle (first STATUS read with BUSY 0 at +%0d), limit %0d",
           waits[w],
           bubbles,
           value,
           (done < 0) ? -1 : done - access,
           (status_zero < 0) ? -1 : status_zero - access,
           limit
           ));
      check_equal($sformatf("CPU_WAIT %0d: cycles with req_valid_i low", waits[w]), valid_low, 0);
      check_equal($sformatf("CPU_WAIT %0d: bubbles", waits[w]), bubbles, 1);
      check_equal($sformatf("CPU_WAIT %0d: BUBBLES", waits[w]), value, 1);
      if (done < 0 || done - access > limit) begin
        fail($sformatf("CPU_WAIT %0d: command not complete within %0d cycles", waits[w], limit));
      end
      if (status_zero < 0 || status_zero - access > limit + 1) begin
        fail($sformatf("CPU_WAIT %0d: STATUS.BUSY not 0 within %0d cycles", waits[w], limit));
      end
      check_equal($sformatf("CPU_WAIT %0d: cycles to completion (rule CPU_WAIT + 7)", waits[w]),
                  done - access, waits[w] + 7);
      apb_write(RegIntStatus, 32'hF);
    end
    apb_write(RegIntEnable, 0);
    target_latency_check("CPU access");
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_target_cpu_wait", test_target_cpu_wait())

  // ------------------------------------------------------------------
  // Reads and writes of a random workload against the memory rules
  // ------------------------------------------------------------------

  // One CPU command under traffic, followed by the rule count
  task automatic target_command(bit [2:0] op, int unsigned addr, bit [63:0] data,
                                int unsigned count);
    bit refused;
    cpu_command(op, addr, data, count, refused);
    if (refused) begin
      fail($sformatf("command %0d at %0d refused", op, addr));
      return;
    end
    target_cmd_op   = op;
    target_cmd_addr = addr;
    target_cmd_left = (op == OpFill) ? count : 1;
    target_cmd_data = data;
    target_cmd_from = apb_access_cycle + 1;
    target_cmd_on   = 1'b1;
    cpu_wait_idle();
  endtask

  task automatic test_target_reads_writes();
    longint unsigned requests = 200000;
    longint unsigned probe_reads_base;
    longint unsigned probe_writes_base;
    longint unsigned model_reads_base;
    longint unsigned model_writes_base;
    bit [31:0] reads;
    bit [31:0] writes;
    bit traffic_done = 1'b0;
    int unsigned commands = 0;
    int unsigned applies = 0;
    ref_prog_t prog;
    void'($value$plusargs("target_requests=%d", requests));

    // Small regions, so that ops meet on words at every distance. Programs 0
    // to 2 share 8-bit entries, 3 and 4 share 64-bit words, and program 4
    // only reads.
    prog = target_random_prog(RefWidth8, 0, 5);
    target_load(0, prog);
    prog = target_random_prog(RefWidth8, 0, 5);
    target_load(1, prog);
    prog = target_random_prog(RefWidth8, 2, 3);
    target_load(2, prog);
    prog = target_random_prog(RefWidth64, 8, 3);
    target_load(3, prog);
    prog = target_random_prog(RefWidth64, 8, 2);
    for (int unsigned slot = 0; slot < 4; slot++) prog.alu[slot].truth = 4'h0;
    target_load(4, prog);
    prog = target_random_prog(RefWidth1, 16, 7);
    target_load(5, prog);
    prog = target_random_prog(RefWidth16, 18, 4);
    target_load(6, prog);
    prog = target_random_prog(RefWidth32, 22, 3);
    target_load(7, prog);
    for (int unsigned p = 0; p < Programs; p++) begin
      note($sformatf("program %0d: %s", p, ref_prog_string(target_progs[p])));
    end
    wait_quiet();

    apb_write(RegRamReads, 0);
    apb_write(RegRamWrites, 0);
    wait_cycles(2);
    probe_reads_base  = tcms_salu_enable_probe_pkg::ram_reads;
    probe_writes_base = tcms_salu_enable_probe_pkg::ram_writes;
    model_reads_base  = model.counters[CountReads].lifetime;
    model_writes_base = model.counters[CountWrites].lifetime;
    target_rules_reset();
    target_rules_on = 1'b1;

    fork
      // Requests in phases at full rate and with gaps; a few fall outside
      // their region
      begin
        for (int unsigned phase = 0; phase < 10; phase++) begin
          gap_percent = (phase % 2 == 1) ? 25 : 0;
          gap_max = 3;
          for (longint unsigned i = 0; i < requests / 10; i++) begin
            int unsigned p = $urandom_range(Programs - 1);
            longint unsigned entries = longint'(1) << target_progs[p].size_log2;
            longint unsigned index = $urandom_range(int'(entries) - 1);
            if ($urandom_range(99) < 2) index = entries + $urandom_range(3);
            send(p, index, $urandom, $urandom_range(3) == 0 ? 32'd0 : $urandom);
          end
          while (requests_pending()) wait_cycles(50);
          note($sformatf(
               "reads and writes: phase %0d done, %0d requests sent",
               phase,
               (phase + 1) * (requests / 10)
               ));
        end
        gap_percent  = 0;
        traffic_done = 1'b1;
      end

      // CPU commands on the same words while the requests run
      begin
        bit [2:0] choices[4] = '{OpRead, OpWrite, OpReadClear, OpFill};
        while (!traffic_done) begin
          bit [2:0] op = choices[$urandom_range(3)];
          int unsigned count = (op == OpFill) ? $urandom_range(6, 1) : 1;
          int unsigned addr = $urandom_range(32 - count);
          int unsigned waits[5] = '{0, 1, 2, 5, 16};
          apb_write(RegCpuWait, waits[$urandom_range(4)]);
          target_command(op, addr, ($urandom_range(3) == 0) ? 64'd0 : {$urandom, $urandom}, count);
          commands++;
          wait_cycles($urandom_range(40));
        end
      end

      // APPLYs: program 7 moves between 32-bit and 64-bit entries, program 0
      // takes a new action in place
      begin
        while (!traffic_done) begin
          wait_cycles($urandom_range(4000, 1000));
          if (traffic_done) break;
          if ($urandom_range(1) == 0) begin
            prog = (target_progs[7].width == RefWidth32) ? target_random_prog(RefWidth64, 12, 2) :
                target_random_prog(RefWidth32, 22, 3);
            target_load(7, prog);
          end else begin
            prog = target_random_prog(RefWidth8, 0, 5);
            target_load(0, prog);
          end
          applies++;
        end
      end
    join

    target_counts_check("reads and writes", probe_reads_base, probe_writes_base, model_reads_base,
                        model_writes_base, reads, writes);
    note($sformatf(
         "reads and writes: %0d requests, %0d CPU commands and %0d APPLYs",
         requests,
         commands,
         applies
         ));
    target_cases_check("reads and writes");
    target_latency_check("reads and writes");
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_target_reads_writes", test_target_reads_writes())

  // ------------------------------------------------------------------
  // Idle: no enable from 16 cycles after the last activity
  // ------------------------------------------------------------------

  // Count every enable from since + 16 for a window of idle cycles
  task automatic target_idle_window(string label, longint since);
    target_idle_window_length(label, since, TargetIdleCycles);
  endtask

  task automatic target_idle_window_length(string label, longint since, int unsigned length);
    longint start = since + TargetIdleAfter;
    longint stop;
    longint unsigned levels;
    longint unsigned enables;
    longint unsigned transfers = apb_transfers;
    longint unsigned accepts = accepted_total;
    if (cycle > start) fail($sformatf("idle %s: window start %0d already passed", label, start));
    wait_until(start);
    levels = tcms_salu_enable_probe_pkg::all_levels();
    enables = tcms_salu_enable_probe_pkg::all_enables();
    stop = start + length;
    wait_until(stop);
    levels  = tcms_salu_enable_probe_pkg::all_levels() - levels;
    enables = tcms_salu_enable_probe_pkg::all_enables() - enables;
    note($sformatf(
         "idle %s: last activity in cycle %0d, %0d enables in cycles %0d to %0d (%0d on the wrappers' clocks)",
         label,
         since,
         levels,
         start,
         stop - 1,
         enables
         ));
    if (apb_transfers != transfers || accepted_total != accepts) begin
      fail($sformatf("idle %s: activity during the window", label));
    end
    if (levels != 0 || enables != 0) begin
      fail($sformatf(
           "idle %s: %0d enables in %0d idle cycles: %s",
           label,
           levels,
           length,
           tcms_salu_enable_probe_pkg::summary()
           ));
    end
  endtask

  function automatic longint target_latest(longint first, longint second);
    return (first > second) ? first : second;
  endfunction

  task automatic test_target_idle();
    longint since;
    longint unsigned ram_before;
    longint unsigned pipe_before;
    longint unsigned gate_before;
    ref_prog_t prog;
    logic [31:0] value;
    bit refused;
    check_equal("idle: test_en_i", test_en, 0);
    if (tcms_salu_enable_probe_pkg::ram_probes == 0) fail("idle: no RAM wrapper probe bound");
    if (tcms_salu_enable_probe_pkg::pipe_probes == 0)
      fail("idle: no pipeline register probe bound");
    if (tcms_salu_enable_probe_pkg::gate_probes == 0) fail("idle: no clock gate probe bound");
    note($sformatf(
         "idle: probes on %0d RAM wrappers, %0d pipeline registers, %0d clock gates",
         tcms_salu_enable_probe_pkg::ram_probes,
         tcms_salu_enable_probe_pkg::pipe_probes,
         tcms_salu_enable_probe_pkg::gate_probes
         ));

    // After the clear
    target_idle_window("after the clear", model.clear_done);

    // After staging writes and an APPLY that moves a region
    prog = target_random_prog(RefWidth16, 0, 6);
    target_load(0, prog);
    target_idle_window("after an APPLY moving a region", apb_access_cycle);

    // After an APPLY of conditions only
    prog.cond[0] = '{1'b1, RefSelA, RefSelLo, RefCmpUlt};
    target_load(0, prog);
    target_idle_window("after an APPLY of conditions", apb_access_cycle);

    // After requests at full rate, which the probe must see
    ram_before  = tcms_salu_enable_probe_pkg::ram_reads + tcms_salu_enable_probe_pkg::ram_writes;
    pipe_before = tcms_salu_enable_probe_pkg::pipe_enables;
    gate_before = tcms_salu_enable_probe_pkg::gate_enables;
    for (int unsigned i = 0; i < 500; i++) send(0, $urandom_range(63), $urandom, $urandom);
    while (requests_pending()) wait_cycles(1);
    wait_cycles(Latency + 2);
    if (tcms_salu_enable_probe_pkg::ram_reads + tcms_salu_enable_probe_pkg::ram_writes == ram_before ||
tcms_salu_enable_probe_pkg::pipe_enables == pipe_before ||
tcms_salu_enable_probe_pkg::gate_enables == gate_before) begin
      fail(
          $sformatf(
          "idle: the probe saw no enables under requests: %s", tcms_salu_enable_probe_pkg::summary()
          ));
    end
    target_idle_window("after requests at full rate", last_accept);

    // After requests with gaps, some of them errors
    gap_percent = 50;
    for (int unsigned i = 0; i < 300; i++) send($urandom_range(1), $urandom_range(70), $urandom);
    while (requests_pending()) wait_cycles(1);
    gap_percent = 0;
    target_idle_window("after requests with gaps and errors", last_accept);

    // After a fill, waiting on the model so that no APB transfer follows
    cpu_command(OpFill, 100, {$urandom, $urandom}, 300, refused);
    while (model.status_busy(cycle) || model.word_pending(cycle)) wait_cycles(1);
    target_idle_window("after a fill", target_latest(apb_access_cycle, cycle));

    // After a read-and-clear under requests
    for (int unsigned i = 0; i < 200; i++) send(0, $urandom_range(63), $urandom, $urandom);
    wait_cycles(10);
    cpu_command(OpReadClear, 3, 0, 1, refused);
    while (model.status_busy(
        cycle
    ) || model.word_pending(
        cycle
    ) || requests_pending()) begin
      wait_cycles(1);
    end
    target_idle_window("after a read-and-clear under requests", target_latest(
                       target_latest(apb_access_cycle, cycle), last_accept));

    // After register reads, a counter clear and an unmapped access
    apb_read(RegRequests, value);
    apb_write(RegErrors, 0);
    apb_read(RegStatus, value);
    target_idle_window("after register accesses", apb_access_cycle);
    apb_read(12'hFFC, value);
    target_idle_window("after an unmapped access", apb_access_cycle);

    // After a refused command
    apb_write(RegCpuAddr, Words);
    apb_write_status(RegCmd, {29'd0, OpRead}, refused);
    check_equal("idle: refused read", refused, 1);
    target_idle_window("after a refused command", apb_access_cycle);

    // After a refused APPLY and an interrupt clear
    prog.base = 16'(Words - 1);
    stage_program(prog);
    apply_program(0, refused);
    check_equal("idle: refused APPLY", refused, 1);
    apb_write(RegIntStatus, 32'hF);
    target_idle_window("after a refused APPLY", apb_access_cycle);

    // After a reset in mid-traffic and its clear
    for (int unsigned i = 0; i < 100; i++) send(0, $urandom_range(63), $urandom, $urandom);
    wait_cycles(30);
    req_queue.delete();
    reset_and_wait();
    while (requests_pending()) wait_cycles(1);
    // A long window after the reset, for anything that wakes up late
    since = target_latest(model.clear_done, last_accept);
    target_idle_window_length("after a reset and its clear", since, TargetIdleLongCycles);
    finish_checks();
  endtask

  `TCMS_SALU_TEST("salu_target_idle", test_target_idle())

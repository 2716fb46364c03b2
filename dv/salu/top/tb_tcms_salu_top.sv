// Stateful stage top-level testbench

module tb_tcms_salu_top;

  import tcms_salu_cfg_pkg::*;
  import tcms_salu_ref_alu_pkg::*;
  import tcms_salu_ref_pkg::*;

  localparam real HalfPeriod = 1.25;
  localparam real Period = 2.5;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned ClearMin = 128;
  localparam int unsigned ClearMax = 160;
  localparam longint QuietCycles = longint'(Latency) + 2;
  localparam int unsigned ReadyWaitLimit = 16;
  localparam int unsigned MessageLimit = 40;
  localparam longint unsigned DefaultWatchdog = 64'd20_000_000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_en = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  // Request and response ports
  logic                  req_valid = 1'b0;
  logic                  req_ready;
  logic [IndexWidth-1:0] req_index = '0;
  logic [           2:0] req_prog = '0;
  logic [          31:0] req_a = '0;
  logic [          31:0] req_b = '0;
  logic                  rsp_valid;
  logic [          31:0] rsp_result;
  logic [           3:0] rsp_pred;
  logic                  rsp_error;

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

  tcms_salu_top u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .test_en_i   (test_en),
      .req_valid_i (req_valid),
      .req_ready_o (req_ready),
      .req_index_i (req_index),
      .req_prog_i  (req_prog),
      .req_a_i     (req_a),
      .req_b_i     (req_b),
      .rsp_valid_o (rsp_valid),
      .rsp_result_o(rsp_result),
      .rsp_pred_o  (rsp_pred),
      .rsp_error_o (rsp_error),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq)
  );

  // Cycle watchdog
  tcms_tb_watchdog #(.Cycles(DefaultWatchdog)) u_watchdog (.clk_i(clk));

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

  // Compare a seen value with the expected one
  function automatic void check_equal(string what, longint unsigned seen,
                                      longint unsigned expected);
    if (seen != expected) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  // Reference model
  tcms_salu_ref model = new();

  // ------------------------------------------------------------------
  // Request driver
  // ------------------------------------------------------------------

  // A request, an idle cycle, or a request pinned to one cycle
  typedef struct {
    bit              idle;
    longint          at;
    int unsigned     prog;
    longint unsigned index;
    bit [31:0]       a;
    bit [31:0]       b;
  } req_item_t;

  // Source of generated requests, extended by tests
  class req_source;
    virtual function bit next(output req_item_t item);
      return 1'b0;
    endfunction
  endclass

  req_item_t       req_queue            [$];
  req_source       source = null;
  int unsigned     gap_percent = 0;
  int unsigned     gap_max = 4;
  int unsigned     withdraw_percent = 0;
  bit              presenting = 1'b0;
  req_item_t       presented;
  int unsigned     gap_left = 0;
  longint          last_accept = -100;
  longint unsigned accepted_total = 0;

  function automatic req_item_t req_item(int unsigned prog, longint unsigned index, bit [31:0] a,
                                         bit [31:0] b, longint at = -1);
    req_item_t item;
    item.idle = 1'b0;
    item.at = at;
    item.prog = prog;
    item.index = index;
    item.a = a;
    item.b = b;
    return item;
  endfunction

  function automatic req_item_t idle_item();
    req_item_t item = req_item(0, 0, 0, 0);
    item.idle = 1'b1;
    return item;
  endfunction

  // Queue a request for the driver, held until accepted
  function automatic void send(int unsigned prog, longint unsigned index, bit [31:0] a = 0,
                               bit [31:0] b = 0);
    req_queue.push_back(req_item(prog, index, a, b));
  endfunction

  // Queue a request that must be accepted in exactly this cycle
  function automatic void send_at(longint at, int unsigned prog, longint unsigned index,
                                  bit [31:0] a = 0, bit [31:0] b = 0);
    req_queue.push_back(req_item(prog, index, a, b, at));
  endfunction

  function automatic bit requests_pending();
    return presenting || req_queue.size() != 0;
  endfunction

  // Drive in the middle of each cycle; the monitor samples at the rising edge
  always @(negedge clk) begin : request_driver
    bit got;
    if (presenting && last_accept == cycle - 1) begin
      presenting = 1'b0;
    end else if (presenting && presented.at >= 0 && presented.at < cycle) begin
      fail($sformatf("request pinned to cycle %0d was not accepted", presented.at));
      presenting = 1'b0;
    end
    while (!presenting) begin
      got = 1'b0;
      if (req_queue.size() != 0) begin
        presented = req_queue.pop_front();
        got = 1'b1;
      end else if (source != null) begin
        got = source.next(presented);
        if (got) presented.at = -1;
      end
      if (!got) break;
      if (presented.idle) begin
        gap_left += 1;
        continue;
      end
      presenting = 1'b1;
      if (gap_percent != 0 && presented.at < 0 && $urandom_range(99) < gap_percent) begin
        gap_left += $urandom_range(gap_max, 1);
      end
    end
    if (gap_left != 0) begin
      gap_left--;
      req_valid = 1'b0;
    end else if (presenting && presented.at >= 0 && presented.at > cycle) begin
      req_valid = 1'b0;
    end else if (presenting && withdraw_percent != 0 && presented.at < 0 && $urandom_range(
            99
        ) < withdraw_percent && !model.ready_expected(
            cycle
        )) begin
      req_valid = 1'b0;
    end else begin
      req_valid = presenting;
    end
    if (presenting) begin
      req_prog  = 3'(presented.prog);
      req_index = IndexWidth'(presented.index);
      req_a     = presented.a;
      req_b     = presented.b;
    end else begin
      req_prog  = 3'($urandom);
      req_index = IndexWidth'($urandom);
      req_a     = $urandom;
      req_b     = $urandom;
    end
  end

  // ------------------------------------------------------------------
  // APB master
  // ------------------------------------------------------------------

  semaphore apb_lock = new(1);
  longint apb_access_cycle = -1;
  logic [31:0] apb_rdata;
  logic apb_slverr;
  ref_apb_t apb_expected;
  longint unsigned apb_transfers = 0;

  function automatic bit at_negedge();
    real phase = $realtime / Period;
    return clk == 1'b0 && phase == $floor(phase) && $realtime > 0.0;
  endfunction

  // One transfer; with setup_at, its setup phase is that cycle
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit slverr,
                              input longint setup_at = -1);
    int unsigned waits;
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
    waits   = 0;
    @(negedge clk);
    while (apb_access_cycle != cycle - 1) begin
      waits++;
      if (waits > ReadyWaitLimit) begin
        fail($sformatf("no pready for the transfer at 0x%03h", addr));
        break;
      end
      @(negedge clk);
    end
    rdata   = apb_rdata;
    slverr  = apb_slverr;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    apb_transfers++;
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

  // Write whose pslverr the caller wants
  task automatic apb_write_status(input logic [11:0] addr, input logic [31:0] data,
                                  output bit slverr, input longint setup_at = -1);
    logic [31:0] rdata;
    apb_transfer(1'b1, addr, data, rdata, slverr, setup_at);
  endtask

  // ------------------------------------------------------------------
  // Monitor and checker
  // ------------------------------------------------------------------

  typedef struct {
    longint    at;
    ref_rsp_t  rsp;
    int unsigned prog;
    longint unsigned index;
  } rsp_expect_t;

  rsp_expect_t     rsp_queue             [$];
  bit              rst_at_start = 1'b0;
  longint          release_cycle = 0;
  longint unsigned responses_checked = 0;
  longint unsigned ready_low_cycles = 0;
  longint unsigned bubbles_seen = 0;
  longint unsigned ram_reads_base = 0;
  longint unsigned ram_writes_base = 0;
  longint unsigned ram_reads_seen = 0;
  longint unsigned ram_writes_seen = 0;
  bit              check_prdata = 1'b1;
  bit              model_on = 1'b1;
  bit              trace_apb = 1'b0;
  longint          trace_from = -1;
  longint          trace_to = -1;
  initial begin
    trace_apb = $test$plusargs("trace_apb");
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  // Enable counts since the last reset
  function automatic void probe_counts();
    ram_reads_seen  = tcms_salu_enable_probe_pkg::ram_reads - ram_reads_base;
    ram_writes_seen = tcms_salu_enable_probe_pkg::ram_writes - ram_writes_base;
  endfunction

  // Reset cycle: outputs low, model back to reset values
  function automatic void monitor_reset();
    if (req_ready !== 1'b0) fail("req_ready_o high in reset");
    if (rsp_valid !== 1'b0) fail("rsp_valid_o high in reset");
    if (pready !== 1'b0) fail("pready_o high in reset");
    if (pslverr !== 1'b0) fail("pslverr_o high in reset");
    if (irq !== 1'b0) fail("irq_o high in reset");
    model.reset();
    rsp_queue.delete();
    release_cycle = cycle;
    model.start(cycle + 1);
    ram_reads_base  = tcms_salu_enable_probe_pkg::ram_reads;
    ram_writes_base = tcms_salu_enable_probe_pkg::ram_writes;
  endfunction

  // Ready against the model; the end of the clear is learned from the port
  function automatic void monitor_ready();
    bit expected;
    if (!model.clear_known) begin
      if (req_ready === 1'b1) begin
        if (cycle - release_cycle < ClearMin || cycle - release_cycle > ClearMax) begin
          fail($sformatf(
               "req_ready_o rose %0d cycles after reset, expected %0d to %0d",
               cycle - release_cycle,
               ClearMin,
               ClearMax
               ));
        end
        model.set_clear_done(cycle);
        note($sformatf("clear done, %0d cycles after reset", cycle - release_cycle));
      end else if (cycle - release_cycle > ClearMax && !model.apply_window(cycle)) begin
        fail($sformatf("req_ready_o still low %0d cycles after reset", cycle - release_cycle));
        model.set_clear_done(cycle);
      end
      return;
    end
    expected = model.ready_expected(cycle);
    if (req_ready !== expected) begin
      fail($sformatf(
           "req_ready_o is %b, expected %b (window %0d, bubble %0d)",
           req_ready,
           expected,
           model.apply_window(
               cycle
           ),
           model.bubble_in(
               cycle
           )
           ));
    end
  endfunction

  // APB access phase against the model, and quiet outputs outside it
  function automatic void monitor_apb();
    ref_apb_t expected;
    bit access = psel === 1'b1 && penable === 1'b1;
    if (!access) begin
      if (check_prdata && prdata !== '0)
        fail($sformatf("prdata_o is 0x%08h outside an access", prdata));
      if (pslverr !== 1'b0) fail("pslverr_o high outside an access");
      return;
    end
    if (pready !== 1'b1) begin
      fail($sformatf("pready_o low in the access to 0x%03h", paddr));
      return;
    end
    if (pwrite && check_prdata && prdata !== '0) begin
      fail($sformatf("prdata_o is 0x%08h in a write", prdata));
    end

    // A STATUS read may be the first sign of the end of the clear
    if (!model.clear_known && !pwrite && {paddr[11:2], 2'b00} == RegStatus && prdata[0] === 1'b1) begin
      if (!model.apply_window(cycle)) fail("STATUS.READY is 1 with req_ready_o low");
      model.set_clear_done(cycle);
    end

    expected = model.apb(cycle, pwrite, paddr, pwdata);
    apb_expected = expected;
    if (trace_apb) begin
      note($sformatf(
           "APB %s 0x%03h data 0x%08h slverr %b, model 0x%08h (%0d..%0d) %s",
           pwrite ? "write" : "read",
           paddr,
           pwrite ? pwdata : prdata,
           pslverr,
           expected.rdata,
           expected.rdata_low,
           expected.rdata_high,
           expected.what
           ));
    end
    apb_access_cycle = cycle;
    apb_rdata = prdata;
    apb_slverr = pslverr;
    if (pslverr !== expected.slverr) begin
      fail($sformatf(
           "pslverr_o is %b for the %s of 0x%03h (0x%08h), expected %b %s",
           pslverr,
           pwrite ? "write" : "read",
           paddr,
           pwdata,
           expected.slverr,
           expected.what
           ));
    end
    if (!pwrite) begin
      if (expected.rdata_exact) begin
        if (prdata !== expected.rdata) begin
          fail($sformatf("read of 0x%03h is 0x%08h, expected 0x%08h", paddr, prdata, expected.rdata
               ));
        end
      end else if (prdata < expected.rdata_low || prdata > expected.rdata_high) begin
        fail($sformatf(
             "read of 0x%03h is %0d, expected %0d to %0d",
             paddr,
             prdata,
             expected.rdata_low,
             expected.rdata_high
             ));
      end
    end
  endfunction

  // Response in this cycle against the oldest expected one
  function automatic void monitor_response();
    rsp_expect_t expected;
    bit due = rsp_queue.size() != 0 && rsp_queue[0].at == cycle;
    if (rsp_queue.size() != 0 && rsp_queue[0].at < cycle) begin
      fail("response queue out of order");
      void'(rsp_queue.pop_front());
    end
    if (!due) begin
      if (rsp_valid !== 1'b0) fail("rsp_valid_o high with no response due");
      return;
    end
    expected = rsp_queue.pop_front();
    responses_checked++;
    if (rsp_valid !== 1'b1) begin
      fail($sformatf(
           "no response for program %0d index %0d accepted in cycle %0d",
           expected.prog,
           expected.index,
           cycle - Latency
           ));
      return;
    end
    if (rsp_error !== expected.rsp.error || rsp_pred !== expected.rsp.pred ||
        rsp_result !== expected.rsp.result) begin
      fail($sformatf(
           "response to program %0d index %0d (accepted in cycle %0d): error %b pred %b result 0x%08h, expected %b %b 0x%08h",
           expected.prog,
           expected.index,
           cycle - Latency,
           rsp_error,
           rsp_pred,
           rsp_result,
           expected.rsp.error,
           expected.rsp.pred,
           expected.rsp.result
           ));
    end
  endfunction

  // Ready in the middle of the cycle, after the drivers have moved; a ready
  // from a register cannot follow them
  logic ready_mid;
  always @(negedge clk) begin : ready_sampler
    #(HalfPeriod / 4);
    ready_mid = req_ready;
  end

  always @(posedge clk) begin : monitor
    bit reset_cycle;
    bit accepted;
    bit bubble;
    ref_rsp_t rsp;
    reset_cycle  = rst_n !== 1'b1 || rst_at_start !== 1'b1;
    rst_at_start = rst_n;
    if (reset_cycle) begin
      monitor_reset();
    end else if (model_on) begin
      monitor_ready();
      if (req_ready !== ready_mid) fail("req_ready_o changed inside a cycle");
      if (req_ready !== 1'b1) ready_low_cycles++;
      accepted = req_valid === 1'b1 && req_ready === 1'b1;
      bubble   = model.clear_known && model.bubble_in(cycle);
      if (bubble) bubbles_seen++;

      // Op entering in the next cycle, in pipeline order
      if (accepted) begin
        rsp = model.request(cycle, req_prog, req_index, req_a, req_b);
        rsp_queue.push_back('{at: cycle + Latency, rsp: rsp, prog: req_prog, index: req_index});
        last_accept = cycle;
        accepted_total++;
      end
      model.step(cycle, accepted, bubble);
      if (cycle >= trace_from && cycle <= trace_to) begin
        note($sformatf(
             "valid %b ready %b accepted %b bubble %b busy %b pending %b from %0d words %0d done %0d irq %b",
             req_valid,
             req_ready,
             accepted,
             bubble,
             model.status_busy(
                 cycle
             ),
             model.word_pending(
                 cycle + 1
             ),
             model.word_pending_from,
             model.cmd_words_left,
             model.cmd_done,
             irq
             ));
      end

      if (irq !== model.irq(cycle)) begin
        fail($sformatf(
             "irq_o is %b, expected %b (INT_STATUS %b, INT_ENABLE %b)",
             irq,
             model.irq(
                 cycle
             ),
             model.int_status,
             model.int_enable
             ));
      end
      monitor_apb();
      monitor_response();
      model.finish_cycle(cycle);
    end
    cycle++;
  end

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

  // Reset for a number of cycles, released in the middle of a cycle
  task automatic reset_dut(int unsigned cycles = ResetCycles);
    if (!at_negedge()) @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Wait for the end of the clear
  task automatic wait_ready();
    int unsigned limit = ClearMax + 8;
    while (!model.clear_known && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (!model.clear_known) fail("the clear never finished");
  endtask

  task automatic reset_and_wait(int unsigned cycles = ResetCycles);
    reset_dut(cycles);
    wait_ready();
  endtask

  // No request in flight, no command busy, every counter event due
  task automatic wait_quiet();
    int unsigned limit = 100000;
    while (limit != 0 && (requests_pending() || gap_left != 0 || cycle <= last_accept + QuietCycles ||
                          model.status_busy(
        cycle
    ) || model.word_pending(
        cycle
    ) || rsp_queue.size() != 0 || (model.cmd_active && cycle <= model.cmd_done + 2))) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("the stage never went quiet");
  endtask

  // Program registers
  task automatic stage_program(ref_prog_t prog);
    for (int unsigned r = 0; r < RefStageRegs; r++) begin
      apb_write(12'(RefStageRegion + 4 * r), ref_stage_reg(prog, RefStageRegion + 4 * r));
    end
  endtask

  task automatic apply_program(int unsigned number, output bit refused,
                               input longint setup_at = -1);
    apb_write_status(RegCmd, {25'd0, 3'(number), 1'b0, OpApply}, refused, setup_at);
  endtask

  task automatic load_program(int unsigned number, ref_prog_t prog);
    bit refused;
    stage_program(prog);
    apply_program(number, refused);
    if (refused) note($sformatf("APPLY of program %0d refused: %s", number, apb_expected.what));
  endtask

  // Program that adds A to lo and B to hi and returns the new lo
  function automatic ref_prog_t prog_adder(bit [2:0] width, int unsigned base,
                                           int unsigned size_log2);
    ref_prog_t prog = ref_prog_reset();
    prog.enable = 1'b1;
    prog.width = width;
    prog.base = 16'(base);
    prog.size_log2 = 5'(size_log2);
    prog.alu[RefLo1] = '{op: RefOpAdd, sel_a: RefSelLo, sel_b: RefSelA, truth: 4'hF};
    prog.alu[RefHi1] = '{op: RefOpAdd, sel_a: RefSelHi, sel_b: RefSelB, truth: 4'hF};
    prog.out_sel = RefOutNewLo;
    prog.out_truth = 4'hF;
    return prog;
  endfunction

  // Random action on a given region
  function automatic ref_prog_t prog_random(bit [2:0] width, int unsigned base,
                                            int unsigned size_log2);
    ref_prog_t prog = ref_random_action();
    prog.width = width;
    prog.base = 16'(base);
    prog.size_log2 = 5'(size_log2);
    return prog;
  endfunction

  // CPU commands; the model checks pslverr and every register read
  task automatic cpu_command(bit [2:0] op, int unsigned addr, bit [63:0] data = 0,
                             int unsigned count = 1, output bit refused);
    apb_write(RegCpuAddr, addr);
    if (op == OpWrite || op == OpFill) begin
      apb_write(RegWdataLo, data[31:0]);
      apb_write(RegWdataHi, data[63:32]);
    end
    if (op == OpFill) apb_write(RegFillCount, count);
    apb_write_status(RegCmd, {29'd0, op}, refused);
  endtask

  // Poll STATUS until BUSY reads 0
  task automatic cpu_wait_idle();
    logic [31:0] status;
    int unsigned limit = 10000;
    do begin
      apb_read(RegStatus, status);
      limit--;
    end while (status[1] === 1'b1 && limit != 0);
    if (limit == 0) fail("STATUS.BUSY never fell");
  endtask

  task automatic cpu_read(int unsigned addr, output bit [63:0] data, input bit clear = 1'b0);
    bit refused;
    logic [31:0] lo;
    logic [31:0] hi;
    cpu_command(clear ? OpReadClear : OpRead, addr, 0, 1, refused);
    cpu_wait_idle();
    apb_read(RegRdataLo, lo);
    apb_read(RegRdataHi, hi);
    data = {hi, lo};
  endtask

  task automatic cpu_write(int unsigned addr, bit [63:0] data);
    bit refused;
    cpu_command(OpWrite, addr, data, 1, refused);
    cpu_wait_idle();
  endtask

  task automatic cpu_fill(int unsigned addr, int unsigned count, bit [63:0] data);
    bit refused;
    cpu_command(OpFill, addr, data, count, refused);
    cpu_wait_idle();
  endtask

  // Counters read when quiet, so exactly
  task automatic check_counters(string where = "");
    logic [31:0] value;
    wait_quiet();
    apb_read(RegRequests, value);
    apb_read(RegRamReads, value);
    apb_read(RegRamWrites, value);
    apb_read(RegErrors, value);
    apb_read(RegBubbles, value);
`ifndef TCMS_SALU_NETLIST
    probe_counts();
    check_equal("RAM wrapper reads", ram_reads_seen, model.counters[CountReads].lifetime);
    check_equal("RAM wrapper writes", ram_writes_seen, model.counters[CountWrites].lifetime);
`endif
    note($sformatf(
         "counters checked%s: %0d reads, %0d writes",
         where,
         model.counters[CountReads].lifetime,
         model.counters[CountWrites].lifetime
         ));
  endtask

  // Whole array through CPU READs, with the traffic stopped
  task automatic check_array();
    logic [31:0] lo;
    logic [31:0] hi;
    bit refused;
    int unsigned mismatches_before = errors;
    wait_quiet();
    note($sformatf("comparing %0d words through CPU READs", Words));
    for (int unsigned word = 0; word < Words; word++) begin
      apb_write(RegCpuAddr, word);
      apb_write_status(RegCmd, {29'd0, OpRead}, refused);
      wait_cycles(5);
      apb_read(RegRdataLo, lo);
      apb_read(RegRdataHi, hi);
      if (errors > mismatches_before + 8) begin
        fail("array comparison stopped after repeated mismatches");
        break;
      end
    end
    wait_quiet();
  endtask

  // End of every test
  task automatic finish_checks();
    source = null;
    wait_quiet();
    check_counters(" at the end");
    check_array();
    check_counters(" after the array read");
    note($sformatf(
         "%0d requests (%0d errors), %0d responses checked, %0d CPU words, %0d bubbles, %0d APB transfers",
         model.ops_requests,
         model.ops_errors,
         responses_checked,
         model.ops_cpu_words,
         model.bubbles_taken,
         apb_transfers
         ));
  endtask

  // ------------------------------------------------------------------
  // Tests
  // ------------------------------------------------------------------

  bit test_go = 1'b0;
  bit test_end = 1'b0;
  bit test_taken = 1'b0;
  int unsigned start_reset_cycles = ResetCycles;

  // Each test runs in its own process, started by name
  `define TCMS_SALU_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_taken = 1'b1; \
      CALL; \
      test_end = 1'b1; \
    end \
  end

  `include "tb_tcms_salu_basic.svh"
  `include "tb_tcms_salu_random.svh"
  `include "tb_tcms_salu_review.svh"
  `include "tb_tcms_salu_resets.svh"
  `include "tb_tcms_salu_targets.svh"
  `include "tb_tcms_salu_rtl_review.svh"
  `include "tb_tcms_salu_signoff.svh"
  `include "tb_tcms_salu_closure.svh"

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
    if (!$value$plusargs("test=%s", test_name)) test_name = "salu_smoke";
    test_en = $test$plusargs("test_en");
    note($sformatf(
         "test %s: %0d words, index width %0d, %0d programs", test_name, Words, IndexWidth, Programs
         ));
    void'($value$plusargs("start_reset=%d", start_reset_cycles));
    #(HalfPeriod / 2) rst_n = 1'b0;
    reset_and_wait(start_reset_cycles);
    test_go = 1'b1;
    wait (test_end);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d failures)", test_name, errors);
    $finish;
  end

endmodule

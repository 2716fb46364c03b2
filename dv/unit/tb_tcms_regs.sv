// Register block testbench

module tb_tcms_regs;
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;

  localparam int unsigned EventWidth = SlotWidth + 1;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned ProgressCycles = 20000;
  localparam int unsigned NumCounters = 7;
  localparam int unsigned IndexBits = $clog2(RowCounters);

  `include "tb_tcms_common.svh"
  `include "tcms_reg_map.svh"

  // Fixed values
  localparam logic [31:0] IdValue = 32'h5443_4D53;
  localparam logic [31:0] Version = 32'd1;

  // Counter order, by address from UPDATES
  localparam int unsigned CountUpdates = 0;
  localparam int unsigned CountStalls = 1;
  localparam int unsigned CountFolds = 2;
  localparam int unsigned CountHeld = 3;
  localparam int unsigned CountReports = 4;
  localparam int unsigned CountEvictions = 5;
  localparam int unsigned CountErrors = 6;

  typedef logic [EventWidth-1:0] event_count_t;

  typedef struct packed {
    logic        sel;
    logic        enable;
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [2:0]  prot;
  } apb_t;

  typedef struct packed {
    logic                    marker_take;
    logic                    drain_done;
    logic                    err_event;
    logic [AxiAddrWidth-1:0] err_addr;
    event_count_t            accepted;
    logic                    stall;
    event_count_t            folds;
    logic                    held_event;
    event_count_t            report;
    event_count_t            evict;
  } events_t;

  // Status inputs, applied at the next step
  typedef struct packed {
    logic clearing;
    logic swap_busy;
    logic draining;
    logic held;
    logic image_bad;
    logic idle;
    logic active_copy;
  } status_t;

  logic       [           11:0] paddr;
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic       [           31:0] pwdata;
  logic       [            3:0] pstrb;
  logic       [            2:0] pprot;
  logic       [           31:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         enable;
  logic                         timer_en;
  logic                         tick_en;
  logic       [           31:0] period;
  logic                         swap_cmd;
  logic       [AxiAddrWidth-1:0] base;
  epoch_cfg_t                   epoch_cfg;
  logic                         cfg_load;
  logic                         marker_take;
  logic                         clearing;
  logic                         swap_busy;
  logic                         draining;
  logic                         held;
  logic                         image_bad;
  logic                         idle;
  logic                         active_copy;
  epoch_t                       epoch;
  logic                         drain_done;
  logic                         err_event;
  logic       [AxiAddrWidth-1:0] err_addr;
  event_count_t                 accepted;
  logic                         stall;
  event_count_t                 folds;
  logic                         held_event;
  event_count_t                 report_event;
  event_count_t                 evict_event;
  logic                         swap_event;
  logic                         irq;

  tcms_regs u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .enable_o      (enable),
      .timer_en_o    (timer_en),
      .tick_en_o     (tick_en),
      .period_o      (period),
      .swap_cmd_o    (swap_cmd),
      .base_o        (base),
      .epoch_cfg_o   (epoch_cfg),
      .cfg_load_o    (cfg_load),
      .marker_take_i (marker_take),
      .clearing_i    (clearing),
      .swap_busy_i   (swap_busy),
      .draining_i    (draining),
      .held_i        (held),
      .image_bad_i   (image_bad),
      .idle_i        (idle),
      .active_copy_i (active_copy),
      .epoch_i       (epoch),
      .drain_done_i  (drain_done),
      .err_event_i   (err_event),
      .err_addr_i    (err_addr),
      .accepted_i    (accepted),
      .stall_i       (stall),
      .folds_i       (folds),
      .held_event_i  (held_event),
      .report_event_i(report_event),
      .evict_event_i (evict_event),
      .swap_event_i  (swap_event),
      .irq_o         (irq)
  );

  tcms_tb_watchdog #(.Cycles(MaxCycles)) u_watchdog (.clk_i(clk));

  // Reference model of the registers, written from the register map
  logic        [ 2:0] model_ctrl;
  logic        [ 4:0] model_int_status;
  logic        [ 4:0] model_int_enable;
  logic        [31:0] model_period;
  logic        [31:0] model_threshold;
  logic               model_mode;
  logic        [31:0] model_key_mask   [4];
  logic        [31:0] model_seed       [4];
  logic        [31:0] model_base_lo;
  logic        [31:0] model_base_hi;
  logic        [63:0] model_err_addr;
  logic        [31:0] model_last_epoch;
  logic               model_image_bad;
  logic        [31:0] model_counter    [NumCounters];
  logic               model_apply_pending;
  logic               model_counted;
  epoch_cfg_t         model_staged;
  logic               model_load_next;
  logic               model_swap_next;

  // Swap state played by the stimulus
  logic               swap_open;
  int unsigned        swap_age;
  int unsigned        swap_length;

  // Run state
  int unsigned        cycles;
  int unsigned        since_reset;
  int unsigned        transfers;
  logic        [31:0] seen_prdata;
  logic               seen_pslverr;
  logic               epoch_pending;
  status_t            status_in;
  apb_t               next_bus;
  events_t            next_events;
  logic               release_pending;
  event               stepped;
  logic        [31:0] preset_value;

  `include "tb_tcms_cases.svh"

  function automatic apb_t idle_bus();
    apb_t bus;
    bus       = '0;
    bus.addr  = 12'($urandom);
    bus.wdata = $urandom;
    bus.strb  = 4'($urandom);
    bus.prot  = 3'($urandom);
    bus.write = 1'($urandom);
    return bus;
  endfunction

  function automatic events_t no_events();
    events_t events;
    events          = '0;
    events.err_addr = {$urandom, $urandom};
    return events;
  endfunction

  // Staged set as the register map defines it from the pending words
  function automatic epoch_cfg_t pending_set();
    epoch_cfg_t cfg;
    cfg           = '0;
    cfg.key_mask  = key_t'({model_key_mask[3], model_key_mask[2], model_key_mask[1],
                            model_key_mask[0]});
    cfg.byte_mode = model_mode;
    cfg.threshold = counter_t'(model_threshold);
    for (int r = 0; r < NumRows; r++) begin
      cfg.seed[r] = model_seed[r];
    end
    return cfg;
  endfunction

  function automatic epoch_cfg_t reset_set();
    epoch_cfg_t cfg;
    cfg          = '0;
    cfg.key_mask = '1;
    return cfg;
  endfunction

  task automatic model_reset();
    model_ctrl          = '0;
    model_int_status    = '0;
    model_int_enable    = '0;
    model_period        = PeriodMin;
    model_threshold     = '0;
    model_mode          = 1'b0;
    model_key_mask      = '{default: '1};
    model_seed          = '{default: '0};
    model_base_lo       = '0;
    model_base_hi       = '0;
    model_err_addr      = '0;
    model_last_epoch    = '0;
    model_image_bad     = 1'b0;
    model_counter       = '{default: '0};
    model_apply_pending = 1'b0;
    model_counted       = 1'b0;
    model_staged        = reset_set();
    model_load_next     = 1'b0;
    model_swap_next     = 1'b0;
  endtask

  // Read value of a word address, and whether it is mapped
  function automatic logic [32:0] expected_read(logic [11:0] addr);
    logic [11:0] word;
    logic [31:0] value;
    word  = {addr[11:2], 2'b00};
    value = '0;
    case (word)
      RegId:        value = IdValue;
      RegBuild:     value = (Version << 16) | (IndexBits << 8) | (NumRows << 4) | NumLanes;
      RegCtrl:      value = 32'(model_ctrl);
      RegCmd:       value = '0;
      RegStatus: begin
        value = 32'({active_copy, idle, model_image_bad, model_apply_pending, held, draining,
                     swap_busy, clearing});
      end
      RegIntStatus: value = 32'(model_int_status);
      RegIntEnable: value = 32'(model_int_enable);
      RegEpoch:     value = 32'(epoch);
      RegPeriod:    value = model_period;
      RegThreshold: value = model_threshold;
      RegMode:      value = 32'(model_mode);
      12'h030, 12'h034, 12'h038, 12'h03C: value = model_key_mask[word[3:2]];
      12'h040, 12'h044, 12'h048, 12'h04C: value = model_seed[word[3:2]];
      RegDrainBaseLo:    value = model_base_lo;
      RegDrainBaseHi:    value = model_base_hi;
      RegDrainErrAddrLo: value = model_err_addr[31:0];
      RegDrainErrAddrHi: value = model_err_addr[63:32];
      RegLastEpoch:      value = model_last_epoch;
      12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094, 12'h098: begin
        value = model_counter[(word-RegUpdates)>>2];
      end
      default: return {1'b0, 32'h0};
    endcase
    return {1'b1, value};
  endfunction

  function automatic logic is_mapped(logic [11:0] addr);
    logic [32:0] result;
    result = expected_read(addr);
    return result[32];
  endfunction

  // Outputs of the cycle, from the model state and this cycle's inputs
  task automatic check_outputs(apb_t bus);
    logic        access;
    logic [32:0] lookup;
    logic [31:0] want_rdata;
    logic        want_err;
    if (!rst_n) begin
      if (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0 || prdata !== '0) begin
        fail($sformatf("pready %b pslverr %b irq %b prdata 0x%08h during reset", pready, pslverr,
                       irq, prdata));
      end
      return;
    end
    if (since_reset >= 2 && pready !== 1'b1) begin
      fail($sformatf("pready %b in cycle %0d after reset", pready, since_reset));
    end
    access     = bus.sel && bus.enable;
    lookup     = expected_read(bus.addr);
    want_rdata = (access && !bus.write && lookup[32]) ? lookup[31:0] : '0;
    want_err   = access && !lookup[32];
    seen_prdata  = prdata;
    seen_pslverr = pslverr;
    if (prdata !== want_rdata) begin
      fail($sformatf("prdata 0x%08h, expected 0x%08h (%s 0x%03h, %s)", prdata, want_rdata,
                     bus.write ? "write" : "read", bus.addr, access ? "access" : "no access"));
    end
    if (access && pslverr !== want_err) begin
      fail($sformatf("pslverr %b at 0x%03h, expected %b", pslverr, bus.addr, want_err));
    end
    if (irq !== |(model_int_status & model_int_enable)) begin
      fail($sformatf("irq %b with INT_STATUS 0x%02h and INT_ENABLE 0x%02h", irq,
                     model_int_status, model_int_enable));
    end
    if ({tick_en, timer_en, enable} !== model_ctrl) begin
      fail($sformatf("control outputs %b, CTRL holds %b", {tick_en, timer_en, enable},
                     model_ctrl));
    end
    if (period !== model_period) begin
      fail($sformatf("period output %0d, PERIOD holds %0d", period, model_period));
    end
    if (base !== {model_base_hi, model_base_lo[31:12], 12'h000}) begin
      fail($sformatf("drain base 0x%016h, expected 0x%08h%08h", base, model_base_hi,
                     model_base_lo));
    end
    if (swap_cmd !== model_swap_next) begin
      fail($sformatf("swap command %b, expected %b", swap_cmd, model_swap_next));
    end
    if (cfg_load !== model_load_next) begin
      fail($sformatf("configuration load %b, expected %b", cfg_load, model_load_next));
    end
    if (epoch_cfg !== model_staged) begin
      fail($sformatf("configuration in use threshold %0d mode %b mask %h, expected %0d %b %h",
                     epoch_cfg.threshold, epoch_cfg.byte_mode, epoch_cfg.key_mask,
                     model_staged.threshold, model_staged.byte_mode, model_staged.key_mask));
    end
  endtask

  // Advance the model over one clock edge
  task automatic model_advance(apb_t bus, events_t events);
    logic        write;
    logic [11:0] word;
    logic [ 4:0] int_events;
    logic [ 4:0] int_clear;
    logic        apply_write;
    logic        apply_now;
    logic        cleared       [NumCounters];
    logic [31:0] increment     [NumCounters];
    epoch_cfg_t  pending;
    logic [ 4:0] status_before;

    write         = bus.sel && bus.enable && bus.write && is_mapped(bus.addr);
    word          = {bus.addr[11:2], 2'b00};
    pending       = pending_set();
    status_before = model_int_status;

    // Interrupt bits: an event wins over its clear
    int_events                 = '0;
    int_events[IntDrainDone]   = events.drain_done;
    int_events[IntDrainErr]    = events.err_event;
    int_events[IntFilterEvict] = events.evict != '0;
    int_events[IntSwapHeld]    = events.held_event;
    int_events[IntSwap]        = events.marker_take;
    int_clear                  = (write && word == RegIntStatus) ? bus.wdata[4:0] : '0;
    if ((int_clear & int_events) != '0) begin
      hit("clear with event");
    end
    model_int_status = (model_int_status & ~int_clear) | int_events;

    // Counters: a write clears, and wins over the count of the same cycle
    increment[CountUpdates]   = 32'(events.accepted);
    increment[CountStalls]    = 32'(events.stall);
    increment[CountFolds]     = 32'(events.folds);
    increment[CountHeld]      = 32'(events.held_event);
    increment[CountReports]   = 32'(events.report);
    increment[CountEvictions] = 32'(events.evict);
    increment[CountErrors]    = 32'(events.err_event);
    for (int unsigned i = 0; i < NumCounters; i++) begin
      cleared[i] = write && word == RegUpdates + 12'(4 * i);
      if (cleared[i]) begin
        if (increment[i] != 0) begin
          hit("counter clear while counting");
        end
        model_counter[i] = '0;
      end else begin
        if (model_counter[i] + increment[i] < model_counter[i]) begin
          hit("counter wrap");
        end
        model_counter[i] = model_counter[i] + increment[i];
      end
    end

    // Drain results
    if (events.err_event && !status_before[IntDrainErr]) begin
      model_err_addr = events.err_addr;
    end
    if (events.err_event && status_before[IntDrainErr]) begin
      hit("error address kept");
    end
    if (events.drain_done) begin
      model_last_epoch = epoch - 1;
      model_image_bad  = image_bad;
    end

    // Configuration at the marker or at once
    apply_write = write && word == RegCmd && bus.wdata[CmdApply];
    apply_now   = apply_write && !model_ctrl[0] && idle && !model_counted && !events.marker_take;
    model_load_next = apply_now;
    if (events.marker_take && model_apply_pending) begin
      model_staged        = pending;
      model_apply_pending = 1'b0;
      hit("apply at marker");
    end
    if (apply_write) begin
      if (apply_now) begin
        if (model_apply_pending) begin
          hit("apply at once while pending");
        end
        model_staged        = pending;
        model_apply_pending = 1'b0;
        hit("apply at once");
      end else begin
        model_apply_pending = 1'b1;
        if (events.marker_take) begin
          hit("apply in marker cycle");
        end
      end
    end
    if (events.accepted != '0) begin
      model_counted = 1'b1;
    end else if (events.marker_take) begin
      model_counted = 1'b0;
    end
    model_swap_next = write && word == RegCmd && bus.wdata[CmdSwap];

    // Register writes
    if (bus.sel && bus.enable) begin
      if (!is_mapped(bus.addr)) begin
        hit(bus.write ? "unmapped write" : "unmapped read");
      end
      if (bus.addr[1:0] != 2'b00) begin
        hit("unaligned access");
      end
    end
    if (write) begin
      if (events.marker_take && (word == RegThreshold || word == RegMode
          || (word >= RegKeyMask0 && word <= 12'h04C))) begin
        hit("pending write in marker cycle");
      end
      case (word)
        RegCtrl:        model_ctrl = bus.wdata[2:0];
        RegIntEnable:   model_int_enable = bus.wdata[4:0];
        RegPeriod:      model_period = clamp_period(bus.wdata);
        RegThreshold:   model_threshold = bus.wdata;
        RegMode:        model_mode = bus.wdata[0];
        12'h030, 12'h034, 12'h038, 12'h03C: model_key_mask[word[3:2]] = bus.wdata;
        12'h040, 12'h044, 12'h048, 12'h04C: model_seed[word[3:2]] = bus.wdata;
        RegDrainBaseLo: model_base_lo = {bus.wdata[31:12], 12'h000};
        RegDrainBaseHi: model_base_hi = bus.wdata;
        default:        ;
      endcase
    end
  endtask

  // Clock engine: drive at the falling edge, check, then let the rising edge come. Only this
  // block calls the checker and the model, and the tests hand it one cycle at a time.
  always @(negedge clk) begin
    apb_t    bus;
    events_t events;
    bus          = next_bus;
    events       = next_events;
    next_bus     = idle_bus();
    next_events  = no_events();
    if (release_pending) begin
      rst_n       = 1'b1;
      since_reset = 0;
    end
    psel         = bus.sel;
    penable      = bus.enable;
    pwrite       = bus.write;
    paddr        = bus.addr;
    pwdata       = bus.wdata;
    pstrb        = bus.strb;
    pprot        = bus.prot;
    marker_take  = events.marker_take;
    swap_event   = events.marker_take;
    drain_done   = events.drain_done;
    err_event    = events.err_event;
    err_addr     = events.err_addr;
    accepted     = events.accepted;
    stall        = events.stall;
    folds        = events.folds;
    held_event   = events.held_event;
    report_event = events.report;
    evict_event  = events.evict;
    clearing     = status_in.clearing;
    swap_busy    = status_in.swap_busy;
    draining     = status_in.draining;
    held         = status_in.held;
    image_bad    = status_in.image_bad;
    idle         = status_in.idle;
    active_copy  = status_in.active_copy;
    #0.5;
    check_outputs(bus);
    if (rst_n) begin
      model_advance(bus, events);
      if (events.marker_take) begin
        epoch_pending = 1'b1;
      end
    end
    release_pending = 1'b0;
    cycles++;
    since_reset++;
    if (cycles % ProgressCycles == 0) begin
      $display("[%0t] %0d cycles, %0d transfers, %0d errors", $time, cycles, transfers, errors);
    end
    ->stepped;
  end

  task automatic step(apb_t bus, events_t events);
    next_bus    = bus;
    next_events = events;
    @(stepped);
  endtask

  // The epoch input follows the markers one cycle late, as the epoch manager does
  always @(posedge clk) begin
    if (epoch_pending) begin
      epoch <= epoch + 1'b1;
      epoch_pending <= 1'b0;
    end
  end

  // One APB transfer with the given events in its access phase
  task automatic transfer(logic write, logic [11:0] addr, logic [31:0] data,
                          events_t access_events, output logic [31:0] rdata,
                          output logic slverr);
    apb_t bus;
    bus        = idle_bus();
    bus.sel    = 1'b1;
    bus.write  = write;
    bus.addr   = addr;
    bus.wdata  = write ? data : $urandom;
    step(bus, no_events());
    bus.enable = 1'b1;
    step(bus, access_events);
    rdata  = seen_prdata;
    slverr = seen_pslverr;
    transfers++;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data,
                           events_t access_events = no_events());
    logic [31:0] rdata;
    logic        slverr;
    transfer(1'b1, addr, data, access_events, rdata, slverr);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    transfer(1'b0, addr, '0, no_events(), data, slverr);
  endtask

  // Read and compare with a value given by the caller
  task automatic expect_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    apb_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, expected));
    end
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) step(idle_bus(), no_events());
  endtask

  task automatic event_cycle(events_t events);
    step(idle_bus(), events);
  endtask

  // Status inputs: quiet block, nothing in flight
  task automatic quiet_status();
    status_in      = '0;
    status_in.idle = 1'b1;
    swap_open      = 1'b0;
  endtask

  // Preset a counter register close to its wrap, which no run reaches by counting. Call it
  // right after a step without events, so the next edge adds nothing to the preset value.
  task automatic preset_counter(int unsigned which, logic [31:0] value);
    preset_value = value;
    case (which)
      0: force u_dut.count_q[0] = preset_value;
      1: force u_dut.count_q[1] = preset_value;
      2: force u_dut.count_q[2] = preset_value;
      3: force u_dut.count_q[3] = preset_value;
      4: force u_dut.count_q[4] = preset_value;
      5: force u_dut.count_q[5] = preset_value;
      default: force u_dut.count_q[6] = preset_value;
    endcase
    #0.1;
    case (which)
      0: release u_dut.count_q[0];
      1: release u_dut.count_q[1];
      2: release u_dut.count_q[2];
      3: release u_dut.count_q[3];
      4: release u_dut.count_q[4];
      5: release u_dut.count_q[5];
      default: release u_dut.count_q[6];
    endcase
    model_counter[which] = value;
  endtask

  task automatic apply_reset(int unsigned length);
    events_t quiet;
    quiet = no_events();
    rst_n = 1'b0;
    model_reset();
    repeat (length) step(idle_bus(), quiet);
    release_pending = 1'b1;
    step(idle_bus(), quiet);
  endtask

  // Reset value of every register, typed from the register map
  task automatic check_reset_values();
    $display("[%0t] reset values", $time);
    expect_read(RegId, IdValue, "ID");
    expect_read(RegBuild, (Version << 16) | (IndexBits << 8) | (NumRows << 4) | NumLanes, "BUILD");
    expect_read(RegCtrl, 32'h0, "CTRL reset");
    expect_read(RegCmd, 32'h0, "CMD reset");
    expect_read(RegStatus, 32'(status_in.idle) << 6, "STATUS reset");
    expect_read(RegIntStatus, 32'h0, "INT_STATUS reset");
    expect_read(RegIntEnable, 32'h0, "INT_ENABLE reset");
    expect_read(RegPeriod, 32'd40000, "PERIOD reset");
    expect_read(RegThreshold, 32'h0, "THRESHOLD reset");
    expect_read(RegMode, 32'h0, "MODE reset");
    for (int unsigned n = 0; n < 4; n++) begin
      expect_read(RegKeyMask0 + 12'(4 * n), 32'hFFFF_FFFF, "KEY_MASK reset");
      expect_read(RegSeed0 + 12'(4 * n), 32'h0, "SEED reset");
    end
    expect_read(RegDrainBaseLo, 32'h0, "DRAIN_BASE_LO reset");
    expect_read(RegDrainBaseHi, 32'h0, "DRAIN_BASE_HI reset");
    expect_read(RegDrainErrAddrLo, 32'h0, "DRAIN_ERR_ADDR_LO reset");
    expect_read(RegDrainErrAddrHi, 32'h0, "DRAIN_ERR_ADDR_HI reset");
    expect_read(RegLastEpoch, 32'h0, "LAST_EPOCH reset");
    for (int unsigned i = 0; i < NumCounters; i++) begin
      expect_read(RegUpdates + 12'(4 * i), 32'h0, "counter reset");
    end
    if (epoch_cfg !== reset_set() || cfg_load !== 1'b0 || swap_cmd !== 1'b0) begin
      fail("configuration in use after reset is not the reset set");
    end
  endtask

  // A transfer whose setup phase is the first cycle after reset
  task automatic first_cycle_access(logic write);
    logic [31:0] seed_value;
    seed_value = $urandom;
    $display("[%0t] %s in the first cycle after reset", $time, write ? "write" : "read");
    if (write) begin
      apb_write(RegSeed0 + 12'h004, seed_value);
      expect_read(RegSeed0 + 12'h004, seed_value, "SEED1 written in the first cycle after reset");
      apb_write(RegSeed0 + 12'h004, 32'h0);
    end else begin
      expect_read(RegId, IdValue, "ID read in the first cycle after reset");
    end
    hit("first cycle access");
  endtask

  // Every mapped register written with random data and read back
  task automatic access_types();
    logic [31:0] data;
    logic [11:0] addr;
    logic [31:0] period_values[10];
    $display("[%0t] access types", $time);
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned word = 0; word < 12'h0A0; word += 4) begin
        addr = 12'(word) | 12'(round);
        apb_write(addr, $urandom);
        apb_read(addr, data);
        apb_read(12'(word) | 12'($urandom_range(3)), data);
      end
    end

    // Fields that read 0 and writes to read-only words
    apb_write(RegCtrl, 32'hFFFF_FFF8);
    expect_read(RegCtrl, 32'h0, "CTRL after a write of bits above its fields");
    apb_write(RegMode, 32'hFFFF_FFFE);
    expect_read(RegMode, 32'h0, "MODE after a write of bits above BYTE");
    apb_write(RegDrainBaseLo, 32'hFFFF_FFFF);
    expect_read(RegDrainBaseLo, 32'hFFFF_F000, "DRAIN_BASE_LO low bits");
    apb_write(RegId, 32'h0);
    expect_read(RegId, IdValue, "ID after a write");
    apb_write(RegEpoch, 32'hFFFF_FFFF);
    expect_read(RegEpoch, 32'(epoch), "EPOCH after a write");
    apb_write(RegLastEpoch, 32'h1234_5678);
    expect_read(RegLastEpoch, model_last_epoch, "LAST_EPOCH after a write");
    apb_write(RegCmd, 32'h0);
    expect_read(RegCmd, 32'h0, "CMD read");

    // PERIOD stores the nearest limit
    period_values = '{32'd0, 32'd1, 32'd39_999, 32'd40_000, 32'd40_001, 32'd19_999_999,
                      32'd20_000_000, 32'd20_000_001, 32'hFFFF_FFFF, 32'h8000_0000};
    foreach (period_values[i]) begin
      apb_write(RegPeriod, period_values[i]);
      expect_read(RegPeriod, clamp_period(period_values[i]), "PERIOD after a write");
    end
  endtask

  // Unmapped words fail, read 0 and change nothing
  task automatic unmapped_sweep();
    logic [31:0] data;
    logic        slverr;
    int unsigned count;
    $display("[%0t] unmapped addresses", $time);
    count = 0;
    for (int unsigned word = 0; word < 4096; word += 4) begin
      if (is_mapped(12'(word))) begin
        continue;
      end
      transfer(1'b1, 12'(word) | 12'($urandom_range(3)), $urandom, no_events(), data, slverr);
      if (!slverr) begin
        fail($sformatf("write to unmapped 0x%03h without pslverr", word));
      end
      transfer(1'b0, 12'(word) | 12'($urandom_range(3)), '0, no_events(), data, slverr);
      if (!slverr || data !== '0) begin
        fail($sformatf("read of unmapped 0x%03h: pslverr %b data 0x%08h", word, slverr, data));
      end
      count++;
    end
    $display("[%0t] %0d unmapped words", $time, count);
    for (int unsigned word = 0; word < 12'h0A0; word += 4) begin
      apb_read(12'(word), data);
    end
  endtask

  // Pending set, CMD.APPLY at the marker and at once
  task automatic staged_config();
    events_t marker;
    events_t update;
    logic [31:0] data;
    $display("[%0t] staged configuration", $time);
    marker             = no_events();
    marker.marker_take = 1'b1;
    update             = no_events();
    update.accepted    = event_count_t'(1);

    // Start from a marker, which takes any apply left pending
    event_cycle(marker);

    // Pending values change nothing without CMD.APPLY
    apb_write(RegCtrl, 32'h1);
    apb_write(RegThreshold, 32'd77);
    apb_write(RegMode, 32'h1);
    apb_write(RegKeyMask0 + 12'h008, 32'h0F0F_0F0F);
    apb_write(RegSeed0, 32'hCAFE_0001);
    event_cycle(marker);
    idle_cycles(2);
    if (epoch_cfg.threshold == counter_t'(77)) begin
      fail("threshold applied at a marker without CMD.APPLY");
    end

    // CMD.APPLY while enabled waits for the marker
    apb_write(RegCmd, 32'h2);
    apb_read(RegStatus, data);
    if (data[4] !== 1'b1) begin
      fail("STATUS.APPLY_PENDING is 0 after CMD.APPLY while enabled");
    end
    idle_cycles(3);
    event_cycle(marker);
    idle_cycles(2);
    if (epoch_cfg.threshold !== counter_t'(77) || epoch_cfg.byte_mode !== 1'b1) begin
      fail("pending set not in use after the marker");
    end

    // A pending write and CMD.APPLY in the marker cycle belong to the next marker
    apb_write(RegThreshold, 32'd91);
    apb_write(RegCmd, 32'h2);
    apb_write(RegThreshold, 32'd92, marker);
    idle_cycles(2);
    if (epoch_cfg.threshold !== counter_t'(91)) begin
      fail("threshold written in the marker cycle was applied at that marker");
    end
    apb_write(RegCmd, 32'h2, marker);
    idle_cycles(1);
    apb_read(RegStatus, data);
    if (data[4] !== 1'b1) begin
      fail("CMD.APPLY in the marker cycle is not pending afterwards");
    end
    event_cycle(marker);
    idle_cycles(1);
    if (epoch_cfg.threshold !== counter_t'(92)) begin
      fail("threshold not applied at the next marker");
    end

    // At once while disabled, idle and with nothing counted
    apb_write(RegCtrl, 32'h0);
    apb_write(RegThreshold, 32'd5);
    apb_write(RegCmd, 32'h2);
    idle_cycles(1);
    if (epoch_cfg.threshold !== counter_t'(5)) begin
      fail("CMD.APPLY while idle did not apply at once");
    end

    // Counted updates keep it pending until the marker
    apb_write(RegCtrl, 32'h1);
    event_cycle(update);
    apb_write(RegCtrl, 32'h0);
    apb_write(RegThreshold, 32'd6);
    apb_write(RegCmd, 32'h2);
    idle_cycles(1);
    if (epoch_cfg.threshold === counter_t'(6)) begin
      fail("CMD.APPLY applied at once after an update was counted");
    end

    // Re-armed at once after the marker, which also clears the earlier pending apply
    event_cycle(marker);
    apb_write(RegThreshold, 32'd8);
    apb_write(RegCmd, 32'h2);
    apb_write(RegThreshold, 32'd9);
    apb_write(RegCtrl, 32'h1);
    apb_write(RegCmd, 32'h2);
    apb_write(RegCtrl, 32'h0);
    apb_write(RegCmd, 32'h2);
    apb_read(RegStatus, data);
    if (data[4] !== 1'b0) begin
      fail("STATUS.APPLY_PENDING is 1 after CMD.APPLY at once");
    end

    // Not idle: pending, and the block becoming idle does not apply it
    status_in.idle = 1'b0;
    apb_write(RegThreshold, 32'd10);
    apb_write(RegCmd, 32'h2);
    status_in.idle = 1'b1;
    idle_cycles(4);
    if (epoch_cfg.threshold === counter_t'(10)) begin
      fail("CMD.APPLY while busy applied without a marker");
    end

    // SWAP and APPLY in one write, and a marker in the cycle of an immediate apply
    apb_write(RegCmd, 32'h3);
    apb_write(RegThreshold, 32'd11);
    apb_write(RegCmd, 32'h2, marker);
    idle_cycles(2);
    apb_write(RegCmd, 32'h2);
    idle_cycles(2);
  endtask

  // Interrupt raise, mask and clear, and the first failing address
  task automatic interrupts();
    events_t     events;
    logic [31:0] data;
    $display("[%0t] interrupts", $time);
    apb_write(RegIntEnable, 32'h0);
    apb_write(RegIntStatus, 32'h1F);
    for (int unsigned bit_index = 0; bit_index < IntBits; bit_index++) begin
      events = no_events();
      case (bit_index)
        IntDrainDone:   events.drain_done = 1'b1;
        IntDrainErr:    events.err_event = 1'b1;
        IntFilterEvict: events.evict = event_count_t'(1);
        IntSwapHeld:    events.held_event = 1'b1;
        default:        events.marker_take = 1'b1;
      endcase
      event_cycle(events);
      idle_cycles(2);
      apb_write(RegIntEnable, 32'(1 << bit_index));
      idle_cycles(1);
      if (irq !== 1'b1) begin
        fail($sformatf("irq low with INT_STATUS bit %0d set and enabled", bit_index));
      end
      apb_write(RegIntEnable, 32'h1F & ~32'(1 << bit_index));
      idle_cycles(1);
      if (irq !== 1'b0) begin
        fail($sformatf("irq high with only INT_STATUS bit %0d set, which is masked", bit_index));
      end
      apb_write(RegIntEnable, 32'h1F);

      // Writes of zeros, of other bits and of bits above the field change nothing
      apb_write(RegIntStatus, 32'h0);
      apb_write(RegIntStatus, 32'hFFFF_FFE0);
      apb_write(RegIntStatus, 32'h1F & ~32'(1 << bit_index));

      // A clear in the cycle of a new event keeps the bit
      apb_write(RegIntStatus, 32'(1 << bit_index), events);
      apb_read(RegIntStatus, data);
      if (data[bit_index] !== 1'b1) begin
        fail($sformatf("INT_STATUS bit %0d cleared by a W1C in the cycle of its event",
                       bit_index));
      end
      apb_write(RegIntStatus, 32'(1 << bit_index));
      idle_cycles(1);

      // An event the cycle after a clear sets it again
      apb_write(RegIntStatus, 32'h1F);
      event_cycle(events);
      idle_cycles(1);
      apb_write(RegIntStatus, 32'h1F);
    end

    // First failing address since DRAIN_ERR was last cleared
    events           = no_events();
    events.err_event = 1'b1;
    events.err_addr  = 64'h0000_0012_3456_7000;
    event_cycle(events);
    events.err_addr = 64'h0000_00AB_CDEF_1000;
    event_cycle(events);
    expect_read(RegDrainErrAddrLo, 32'h3456_7000, "first failing address, low");
    expect_read(RegDrainErrAddrHi, 32'h0000_0012, "first failing address, high");

    // An error in the cycle of the clear finds the bit set and keeps the address
    events.err_addr = 64'h0000_0034_0000_2000;
    apb_write(RegIntStatus, 32'(1 << IntDrainErr), events);
    expect_read(RegDrainErrAddrLo, 32'h3456_7000, "address kept at a clear with error");
    apb_write(RegIntStatus, 32'(1 << IntDrainErr));
    events.err_addr = 64'h0000_0056_0000_3000;
    event_cycle(events);
    expect_read(RegDrainErrAddrHi, 32'h0000_0056, "address taken after the clear");

    // Drain end takes the drained epoch and the image state
    status_in.image_bad = 1'b1;
    events    = no_events();
    events.marker_take = 1'b1;
    event_cycle(events);
    idle_cycles(2);
    events    = no_events();
    events.drain_done = 1'b1;
    event_cycle(events);
    status_in.image_bad = 1'b0;
    expect_read(RegLastEpoch, 32'(epoch - 1), "LAST_EPOCH after a drain");
    apb_write(RegIntEnable, 32'h0);
  endtask

  // Counters count, clear on a write, also while counting, and wrap
  task automatic counters();
    events_t     events;
    logic [31:0] data;
    $display("[%0t] counters", $time);
    for (int unsigned i = 0; i < NumCounters; i++) begin
      apb_write(RegUpdates + 12'(4 * i), $urandom);
    end
    for (int unsigned n = 0; n < 50; n++) begin
      event_cycle(random_events(1'b0));
    end
    for (int unsigned i = 0; i < NumCounters; i++) begin
      apb_read(RegUpdates + 12'(4 * i), data);
    end

    // A clear in a counting cycle leaves 0
    events              = no_events();
    events.accepted     = event_count_t'(NumLanes);
    events.stall        = 1'b1;
    events.folds        = event_count_t'(1);
    events.held_event   = 1'b1;
    events.report       = event_count_t'(NumLanes);
    events.evict        = event_count_t'(1);
    events.err_event    = 1'b1;
    for (int unsigned i = 0; i < NumCounters; i++) begin
      apb_write(RegUpdates + 12'(4 * i), 32'h0, events);
      expect_read(RegUpdates + 12'(4 * i), 32'h0, "counter cleared in a counting cycle");
    end

    // Wrap around from a preset just below 2^32
    for (int unsigned i = 0; i < NumCounters; i++) begin
      idle_cycles(1);
      preset_counter(i, 32'hFFFF_FFFE);
      event_cycle(events);
      event_cycle(events);
      event_cycle(no_events());
      apb_read(RegUpdates + 12'(4 * i), data);
    end
    apb_write(RegIntStatus, 32'h1F);
  endtask

  // Random events of one cycle, with a swap that the stimulus keeps consistent
  function automatic events_t random_events(logic allow_marker);
    events_t                 events;
    logic [AxiAddrWidth-1:0] address;
    events = no_events();
    if ($urandom_range(99) < 40) begin
      events.accepted = event_count_t'($urandom_range(NumLanes));
    end
    events.stall      = $urandom_range(99) < 20;
    events.folds      = ($urandom_range(99) < 10) ? event_count_t'($urandom_range(NumLanes, 1)) : '0;
    events.report     = ($urandom_range(99) < 10) ? event_count_t'($urandom_range(NumLanes, 1)) : '0;
    events.evict      = ($urandom_range(99) < 5) ? event_count_t'($urandom_range(NumLanes, 1)) : '0;
    events.held_event = swap_open && $urandom_range(99) < 5;
    events.err_event  = swap_open && $urandom_range(99) < 5;
    address           = {$urandom, $urandom};
    events.err_addr   = {address[63:12], 12'h000};
    if (allow_marker && !swap_open && $urandom_range(99) < 3) begin
      events.marker_take = 1'b1;
      events.accepted    = '0;
    end
    if (swap_open && swap_age >= swap_length) begin
      events.drain_done = 1'b1;
    end
    return events;
  endfunction

  // Status inputs that follow the swap of the stimulus
  task automatic random_status(events_t events);
    status_in.idle = !swap_open && !events.marker_take && events.accepted == '0
                     && $urandom_range(99) < 70;
    if (events.marker_take) begin
      swap_open   = 1'b1;
      swap_age    = 0;
      swap_length = $urandom_range(60, 5);
      status_in.active_copy = ~status_in.active_copy;
    end else if (events.drain_done) begin
      swap_open = 1'b0;
    end else if (swap_open) begin
      swap_age++;
    end
    status_in.swap_busy = swap_open && swap_age > 0;
    status_in.draining  = swap_open && swap_age > 2;
    status_in.held      = swap_open && $urandom_range(99) < 30;
    status_in.image_bad = $urandom_range(99) < 30;
    if ($urandom_range(999) == 0) begin
      status_in.clearing = ~status_in.clearing;
    end
  endtask

  // Random registers and events, with the model checking every cycle
  task automatic random_step(apb_t bus);
    events_t events;
    events = random_events(1'b1);
    random_status(events);
    step(bus, events);
  endtask

  task automatic random_phase(int unsigned length);
    apb_t          bus;
    logic   [11:0] addr;
    int unsigned   done;
    $display("[%0t] random phase of %0d cycles", $time, length);
    done = 0;
    while (done < length) begin
      if ($urandom_range(99) < 60) begin
        // Software-like transfer, mostly to the useful registers
        case ($urandom_range(9))
          0, 1:    addr = RegCmd;
          2:       addr = RegIntStatus;
          3:       addr = RegCtrl;
          4:       addr = RegUpdates + 12'(4 * $urandom_range(NumCounters - 1));
          5:       addr = 12'($urandom);
          default: addr = 12'(4 * $urandom_range(12'h0A0 / 4 - 1));
        endcase
        if ($urandom_range(9) == 0) begin
          addr[1:0] = 2'($urandom);
        end
        bus        = idle_bus();
        bus.sel    = 1'b1;
        bus.addr   = addr;
        bus.write  = $urandom_range(99) < 60;
        if (addr == RegCtrl) begin
          bus.wdata = $urandom_range(99) < 50 ? 32'h0 : $urandom;
        end else if (addr == RegCmd) begin
          bus.wdata = 32'($urandom_range(3));
        end
        random_step(bus);
        bus.enable = 1'b1;
        random_step(bus);
        transfers++;
        done += 2;
      end else begin
        random_step(idle_bus());
        done++;
      end
    end
  endtask

  // Reset asserted between clock edges with a transfer and events in flight
  task automatic reset_mid_operation();
    apb_t    bus;
    events_t events;
    $display("[%0t] reset in mid-operation", $time);
    bus         = idle_bus();
    bus.sel     = 1'b1;
    bus.write   = 1'b1;
    bus.addr    = RegIntEnable;
    bus.wdata   = 32'h1F;
    step(bus, no_events());
    bus.enable        = 1'b1;
    events            = no_events();
    events.held_event = 1'b1;
    events.evict      = event_count_t'(1);
    events.accepted   = event_count_t'(1);
    next_bus          = bus;
    next_events       = events;
    @(negedge clk);
    #0.3;
    rst_n = 1'b0;
    #0.1;
    if (pready !== 1'b0 || pslverr !== 1'b0 || irq !== 1'b0 || swap_cmd !== 1'b0
        || cfg_load !== 1'b0 || enable !== 1'b0) begin
      fail("outputs not at reset values right after an asynchronous reset");
    end
    hit("reset in mid-operation");
    model_reset();
    @(stepped);
    apply_reset($urandom_range(4, 1));
  endtask

  initial begin
    int unsigned length;
    length = cycles_per_mix(60000);
    $display("Register test: %0d lanes, %0d rows, %0d index bits", NumLanes, NumRows, IndexBits);
    cycles        = 0;
    errors        = 0;
    transfers     = 0;
    epoch         = '0;
    epoch_pending = 1'b0;
    release_pending = 1'b0;
    next_bus      = idle_bus();
    next_events   = no_events();
    since_reset   = 0;
    swap_age      = 0;
    swap_length   = 0;
    quiet_status();
    apply_reset(3);

    first_cycle_access(1'b0);
    check_reset_values();
    access_types();
    unmapped_sweep();
    staged_config();
    interrupts();
    counters();
    random_phase(length);

    reset_mid_operation();
    quiet_status();
    first_cycle_access(1'b1);
    check_reset_values();
    staged_config();
    random_phase(length / 2);

    // Corners that the run must have reached
    report_hits("Corners reached");
    check_reached();
    $display("%0d cycles, %0d transfers", cycles, transfers);
    finish_test(errors == 0, $sformatf("%0d errors", errors));
  end

  task automatic check_reached();
    string names[$];
    names = '{"first cycle access", "unmapped read", "unmapped write", "unaligned access",
              "apply at marker", "apply at once", "apply at once while pending",
              "apply in marker cycle", "pending write in marker cycle", "clear with event",
              "counter clear while counting", "counter wrap", "error address kept",
              "reset in mid-operation"};
    foreach (names[i]) begin
      if (!hits.exists(names[i])) begin
        fail($sformatf("corner not reached: %s", names[i]));
      end
    end
  endtask

endmodule

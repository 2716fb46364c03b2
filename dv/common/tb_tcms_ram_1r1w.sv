// RAM wrapper testbench

module tb_tcms_ram_1r1w #(
    parameter int unsigned Depth = 1024
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned TileWords = 128;
  localparam int unsigned TileAddrWidth = $clog2(TileWords);
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfWidth = 32;
  localparam int unsigned HotWords = 4;
  localparam int unsigned ProgressCycles = 20000;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [Halves-1:0][HalfWidth-1:0] word_t;

  logic                      clk;
  logic                      rst_n;
  logic                      re;
  addr_t                     raddr;
  word_t                     rdata;
  logic                      we;
  addr_t                     waddr;
  logic  [       Halves-1:0] wmask;
  word_t                     wdata;
  logic                      clr;
  logic  [TileAddrWidth-1:0] clr_addr;

  tcms_ram_1r1w #(
      .Depth(Depth)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .re_i      (re),
      .raddr_i   (raddr),
      .rdata_o   (rdata),
      .we_i      (we),
      .waddr_i   (waddr),
      .wmask_i   (wmask),
      .wdata_i   (wdata),
      .clr_i     (clr),
      .clr_addr_i(clr_addr)
  );

  // Reference: one entry per known half, keyed by pair word and half
  logic        [HalfWidth-1:0] ref_mem        [int unsigned];

  // Expected read data, held until the next read
  logic                        expect_valid;
  logic        [HalfWidth-1:0] expect_data    [  Halves];
  logic        [   Halves-1:0] expect_known;
  logic        [   Halves-1:0] expect_collide;

  int unsigned                 cycles;
  int unsigned                 reads;
  int unsigned                 checked_halves;
  int unsigned                 collisions;
  int unsigned                 clears;
  int unsigned                 errors;
  int unsigned                 num_cycles;
  bit                          two_state;
  logic                        unknown_probe;
  addr_t                       hot_addr       [HotWords];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int unsigned key_of(addr_t addr, int h);
    return int'(addr) * Halves + h;
  endfunction

  function automatic addr_t random_addr();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 60) begin
      return hot_addr[$urandom_range(HotWords-1)];
    end
    return addr_t'($urandom_range(Depth - 1));
  endfunction

  // Check the held read data against the reference
  task automatic check_read();
    if (!expect_valid) begin
      return;
    end
    for (int h = 0; h < Halves; h++) begin
      if (expect_collide[h]) begin
        if (!two_state && rdata[h] !== 'x) begin
          $error("cycle %0d: half %0d read in its write cycle gave %h, expected all X", cycles, h,
                 rdata[h]);
          errors++;
        end
      end else if (expect_known[h]) begin
        checked_halves++;
        if (rdata[h] !== expect_data[h]) begin
          $error("cycle %0d: half %0d read %h, expected %h", cycles, h, rdata[h], expect_data[h]);
          errors++;
        end
      end
    end
  endtask

  // Drive one cycle of stimulus and update the reference
  task automatic drive(int unsigned read_pct, int unsigned write_pct, int unsigned clear_pct);
    re    = 1'b0;
    we    = 1'b0;
    clr   = 1'b0;
    raddr = random_addr();
    waddr = random_addr();
    wmask = Halves'($urandom_range(3));
    for (int h = 0; h < Halves; h++) begin
      wdata[h] = $urandom;
    end
    clr_addr = TileAddrWidth'($urandom_range(TileWords - 1));
    if ($urandom_range(1) == 0) begin
      clr_addr = TileAddrWidth'(hot_addr[$urandom_range(HotWords-1)]);
    end

    if ($urandom_range(99) < clear_pct) begin
      clr = 1'b1;
    end else begin
      re = $urandom_range(99) < read_pct;
      we = $urandom_range(99) < write_pct;
      if (we && re && $urandom_range(3) == 0) begin
        waddr = raddr;
      end
    end

    // Compute the read result before this cycle's write
    if (re) begin
      reads++;
      expect_valid = 1'b1;
      for (int h = 0; h < Halves; h++) begin
        expect_collide[h] = we && wmask[h] && waddr == raddr;
        expect_known[h]   = ref_mem.exists(key_of(raddr, h));
        expect_data[h]    = expect_known[h] ? ref_mem[key_of(raddr, h)] : 'x;
        if (expect_collide[h]) begin
          collisions++;
        end
      end
    end

    // Apply the write or the clear
    if (we) begin
      for (int h = 0; h < Halves; h++) begin
        if (wmask[h]) begin
          ref_mem[key_of(waddr, h)] = wdata[h];
        end
      end
    end
    if (clr) begin
      clears++;
      for (int unsigned w = clr_addr; w < Depth; w += TileWords) begin
        for (int h = 0; h < Halves; h++) begin
          ref_mem[key_of(addr_t'(w), h)] = '0;
        end
      end
    end
  endtask

  task automatic idle();
    re  = 1'b0;
    we  = 1'b0;
    clr = 1'b0;
  endtask

  // Run one phase of a given mix
  task automatic phase(string name, int unsigned length, int unsigned read_pct,
                       int unsigned write_pct, int unsigned clear_pct);
    $display("[%0t] phase %s: %0d cycles", $time, name, length);
    for (int unsigned i = 0; i < length; i++) begin
      @(negedge clk);
      check_read();
      if (i % 64 == 0) begin
        for (int k = 0; k < HotWords; k++) begin
          hot_addr[k] = addr_t'($urandom_range(Depth - 1));
        end
      end
      drive(read_pct, write_pct, clear_pct);
      cycles++;
      if (cycles % ProgressCycles == 0) begin
        $display("[%0t] %0d cycles, %0d reads, %0d halves checked, %0d errors", $time, cycles,
                 reads, checked_halves, errors);
      end
    end
  endtask

  // Sweep every tile word as the bank controller does after reset
  task automatic clear_sweep();
    $display("[%0t] clear sweep", $time);
    for (int unsigned w = 0; w < TileWords; w++) begin
      @(negedge clk);
      check_read();
      idle();
      clr      = 1'b1;
      clr_addr = TileAddrWidth'(w);
      clears++;
      for (int unsigned p = w; p < Depth; p += TileWords) begin
        for (int h = 0; h < Halves; h++) begin
          ref_mem[key_of(addr_t'(p), h)] = '0;
        end
      end
      cycles++;
    end
  endtask

  // Clear a word whose write is still held inside the wrapper
  task automatic clear_behind_write(int unsigned count);
    addr_t addr;
    $display("[%0t] clear behind a held write: %0d times", $time, count);
    for (int unsigned n = 0; n < count; n++) begin
      addr = addr_t'($urandom_range(Depth - 1));
      @(negedge clk);
      check_read();
      drive(0, 0, 0);
      re    = 1'b1;
      we    = 1'b1;
      raddr = addr;
      waddr = addr;
      wmask = '1;
      expect_valid = 1'b1;
      expect_collide = '1;
      for (int h = 0; h < Halves; h++) begin
        ref_mem[key_of(addr, h)] = wdata[h];
      end
      @(negedge clk);
      check_read();
      idle();
      clr      = 1'b1;
      clr_addr = TileAddrWidth'(addr);
      clears++;
      for (int unsigned p = clr_addr; p < Depth; p += TileWords) begin
        for (int h = 0; h < Halves; h++) begin
          ref_mem[key_of(addr_t'(p), h)] = '0;
        end
      end
      @(negedge clk);
      check_read();
      idle();
      repeat (2) @(negedge clk);
      check_read();
      re    = 1'b1;
      raddr = addr;
      reads++;
      expect_collide = '0;
      expect_known   = '1;
      for (int h = 0; h < Halves; h++) begin
        expect_data[h] = '0;
      end
      cycles += 5;
    end
  endtask

  // Reset under traffic: buffered writes are lost, so forget everything
  task automatic apply_reset();
    $display("[%0t] reset", $time);
    @(negedge clk);
    idle();
    rst_n = 1'b0;
    ref_mem.delete();
    expect_valid = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", num_cycles)) begin
      num_cycles = 200000;
    end
    // Expect X from a same-cycle half only where the simulator keeps X
    unknown_probe = 1'bx;
    two_state = $test$plusargs("two_state") || !$isunknown(unknown_probe);
    $display("RAM wrapper test: Depth %0d, %s, %0d cycles per mix", Depth,
             (Depth * 64 > 4096) ? "macro tiles" : "flops", num_cycles);
    errors         = 0;
    cycles         = 0;
    reads          = 0;
    checked_halves = 0;
    collisions     = 0;
    clears         = 0;
    expect_valid   = 1'b0;
    expect_known   = '0;
    expect_collide = '0;
    for (int k = 0; k < HotWords; k++) begin
      hot_addr[k] = '0;
    end
    idle();
    raddr    = '0;
    waddr    = '0;
    wmask    = '0;
    wdata    = '0;
    clr_addr = '0;
    rst_n    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Start from the unknown initial contents, then from a cleared RAM
    phase("uninitialized", num_cycles / 8, 50, 50, 0);
    clear_sweep();
    phase("read after clear", Depth * 2 + 16, 100, 0, 0);
    phase("full load", num_cycles, 100, 100, 0);
    phase("mixed", num_cycles, 60, 60, 0);
    phase("sparse", num_cycles / 4, 20, 20, 0);
    phase("clears", num_cycles / 4, 40, 40, 2);
    clear_behind_write(200);
    apply_reset();
    clear_sweep();
    phase("after reset", num_cycles / 4, 90, 90, 0);

    // Let the write buffer drain, then read back every word
    @(negedge clk);
    check_read();
    idle();
    repeat (4) @(negedge clk);
    $display("[%0t] read back", $time);
    for (int unsigned w = 0; w < Depth; w++) begin
      @(negedge clk);
      check_read();
      idle();
      re    = 1'b1;
      raddr = addr_t'(w);
      expect_valid = 1'b1;
      expect_collide = '0;
      for (int h = 0; h < Halves; h++) begin
        expect_known[h] = ref_mem.exists(key_of(raddr, h));
        expect_data[h]  = expect_known[h] ? ref_mem[key_of(raddr, h)] : 'x;
      end
      cycles++;
    end
    @(negedge clk);
    check_read();
    idle();
    repeat (4) @(negedge clk);
    check_read();

    $display("%0d cycles, %0d reads, %0d halves checked, %0d same-cycle halves, %0d clears",
             cycles, reads, checked_halves, collisions, clears);
    if (errors == 0 && checked_halves > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd100 * 64'd1000000);
    $error("watchdog: simulation did not finish");
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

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

  `include "tb_tcms_common.svh"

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

  tcms_tb_watchdog u_watchdog (.clk_i(clk));

  // Reference: one entry per known half, keyed by pair word and half
  logic            [HalfWidth-1:0] ref_mem          [int unsigned];

  // Expected read data, held until the next read
  logic                            expect_valid;
  logic            [HalfWidth-1:0] expect_data      [  Halves];
  logic            [   Halves-1:0] expect_known;

  // Write of the previous cycle, for reads right behind it
  logic                            last_we;
  addr_t                           last_waddr;

  longint unsigned                 cycles;
  int unsigned                     reads;
  int unsigned                     checked_halves;
  int unsigned                     read_after_write;
  int unsigned                     same_tile_word;
  int unsigned                     same_tile;
  int unsigned                     dropped;
  int unsigned                     clears;
  int unsigned                     num_cycles;
  addr_t                           hot_addr         [HotWords];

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

  // Pick a write address that shares a tile word or a tile with the read
  function automatic addr_t neighbour_of(addr_t addr);
    int unsigned pick;
    int unsigned other;
    pick  = $urandom_range(1);
    other = int'(addr);
    if (pick == 0 && Depth > TileWords) begin
      other = (int'(addr) + TileWords * (1 + $urandom_range(Depth / TileWords - 1))) % Depth;
    end else if (Depth > 1) begin
      other = int'(addr) ^ 1;
      if (other >= Depth) begin
        other = int'(addr) - 1;
      end
    end
    return addr_t'(other);
  endfunction

  // Record the read of this cycle against the reference before its write
  task automatic expect_read();
    reads++;
    expect_valid = 1'b1;
    for (int h = 0; h < Halves; h++) begin
      expect_known[h] = ref_mem.exists(key_of(raddr, h));
      expect_data[h]  = expect_known[h] ? ref_mem[key_of(raddr, h)] : 'x;
    end
  endtask

  // Check the held read data against the reference
  task automatic check_read();
    if (!expect_valid) begin
      return;
    end
    for (int h = 0; h < Halves; h++) begin
      if (expect_known[h]) begin
        checked_halves++;
        if (rdata[h] !== expect_data[h]) begin
          $error("cycle %0d: half %0d of pair word %0d read %h, expected %h", cycles, h, raddr,
                 rdata[h], expect_data[h]);
          errors++;
        end
      end
    end
  endtask

  task automatic clear_reference(int unsigned tile_word);
    for (int unsigned w = tile_word; w < Depth; w += TileWords) begin
      for (int h = 0; h < Halves; h++) begin
        ref_mem[key_of(addr_t'(w), h)] = '0;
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
    wmask = Halves'($urandom_range(1, 3));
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
      if (re && last_we && $urandom_range(3) == 0) begin
        raddr = last_waddr;
      end
      if (we && re && $urandom_range(2) == 0) begin
        waddr = neighbour_of(raddr);
      end
      // Never read and write one pair word in a cycle
      if (we && re && waddr == raddr) begin
        dropped++;
        if ($urandom_range(1) == 0) begin
          we = 1'b0;
        end else begin
          re = 1'b0;
        end
      end
    end

    if (re) begin
      expect_read();
      if (last_we && raddr == last_waddr) begin
        read_after_write++;
      end
      if (we && waddr == raddr) begin
        $error("cycle %0d: read and write of pair word %0d in one cycle", cycles, raddr);
        errors++;
      end
      if (we && waddr[TileAddrWidth-1:0] == raddr[TileAddrWidth-1:0]) begin
        same_tile_word++;
      end
      if (we && (waddr >> TileAddrWidth) == (raddr >> TileAddrWidth)) begin
        same_tile++;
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
      clear_reference(clr_addr);
    end
    last_we    = we;
    last_waddr = waddr;
  endtask

  task automatic idle();
    re      = 1'b0;
    we      = 1'b0;
    clr     = 1'b0;
    last_we = 1'b0;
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

  // Clear one tile word in the next cycle
  task automatic clear_word(int unsigned word);
    @(negedge clk);
    check_read();
    idle();
    clr      = 1'b1;
    clr_addr = TileAddrWidth'(word);
    clears++;
    clear_reference(clr_addr);
  endtask

  // Read one pair word in the next cycle
  task automatic read_word(addr_t addr);
    @(negedge clk);
    check_read();
    idle();
    re    = 1'b1;
    raddr = addr;
    expect_read();
  endtask

  // Sweep every tile word as the bank controller does after reset
  task automatic clear_sweep();
    $display("[%0t] clear sweep", $time);
    for (int unsigned w = 0; w < TileWords; w++) begin
      clear_word(w);
      cycles++;
    end
  endtask

  // Write a word, clear its tile word in the next cycle and read it back
  task automatic clear_after_write(int unsigned count);
    addr_t addr;
    $display("[%0t] clear right after a write: %0d times", $time, count);
    for (int unsigned n = 0; n < count; n++) begin
      addr = addr_t'($urandom_range(Depth - 1));
      @(negedge clk);
      check_read();
      drive(0, 0, 0);
      we    = 1'b1;
      waddr = addr;
      wmask = '1;
      for (int h = 0; h < Halves; h++) begin
        ref_mem[key_of(addr, h)] = wdata[h];
      end
      clear_word(int'(addr));
      read_word(addr);
      cycles += 3;
    end
  endtask

  // Reset under traffic, then restart from a cleared RAM
  task automatic apply_reset();
    $display("[%0t] reset", $time);
    @(negedge clk);
    check_read();
    idle();
    expect_valid = 1'b0;
    hold_reset(3);
  endtask

  // Read every pair word back
  task automatic read_back();
    $display("[%0t] read back", $time);
    for (int unsigned w = 0; w < Depth; w++) begin
      read_word(addr_t'(w));
      cycles++;
    end
    @(negedge clk);
    check_read();
    idle();
    repeat (4) @(negedge clk);
    check_read();
  endtask

  initial begin
    string failure;
    num_cycles = cycles_per_mix(200000);
    $display("RAM wrapper test: Depth %0d, %s, %0d cycles per mix", Depth,
             (Depth * 64 > 4096) ? "macro tiles" : "flops", num_cycles);
    errors           = 0;
    cycles           = 0;
    reads            = 0;
    checked_halves   = 0;
    read_after_write = 0;
    same_tile_word   = 0;
    same_tile        = 0;
    dropped          = 0;
    clears           = 0;
    expect_valid     = 1'b0;
    expect_known     = '0;
    for (int k = 0; k < HotWords; k++) begin
      hot_addr[k] = '0;
    end
    idle();
    raddr      = '0;
    waddr      = '0;
    wmask      = '0;
    wdata      = '0;
    clr_addr   = '0;
    last_waddr = '0;
    hold_reset(4);

    // Start from the unknown initial contents, then from a cleared RAM
    phase("uninitialized", num_cycles / 8, 50, 50, 0);
    clear_sweep();
    phase("read after clear", Depth * 2 + 16, 100, 0, 0);
    phase("full load", num_cycles, 100, 100, 0);
    phase("mixed", num_cycles, 60, 60, 0);
    phase("sparse", num_cycles / 4, 20, 20, 0);
    phase("clears", num_cycles / 4, 40, 40, 2);
    clear_after_write(200);
    read_back();
    apply_reset();
    clear_sweep();
    phase("after reset", num_cycles / 4, 90, 90, 0);
    read_back();

    $display("%0d cycles, %0d reads, %0d halves checked, %0d clears", cycles, reads,
             checked_halves, clears);
    $display("%0d reads right after a write of the word, %0d beside a write in one tile",
             read_after_write, same_tile);
    $display("%0d reads in the tile word of a write, %0d same pair word accesses dropped",
             same_tile_word, dropped);
    failure = $sformatf(
        "%0d errors, %0d halves checked, %0d reads right after a write",
        errors,
        checked_halves,
        read_after_write
    );
    finish_test(errors == 0 && checked_halves > 0 && read_after_write > 0, failure);
  end

endmodule

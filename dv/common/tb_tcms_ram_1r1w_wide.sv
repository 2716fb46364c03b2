// Queue RAM wrapper testbench

module tb_tcms_ram_1r1w_wide #(
    parameter int unsigned Width    = 100,
    parameter int unsigned Depth    = 256,
    parameter bit          UseTiles = 1'b1
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned ProgressCycles = 20000;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [Width-1:0] word_t;

  `include "tb_tcms_common.svh"

  logic  re;
  addr_t raddr;
  word_t rdata;
  logic  we;
  addr_t waddr;
  word_t wdata;

  tcms_ram_1r1w_wide #(
      .Width   (Width),
      .Depth   (Depth),
      .UseTiles(UseTiles)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .test_en_i (1'b0),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  tcms_tb_watchdog u_watchdog (.clk_i(clk));

  // Reference words, only those written
  word_t       ref_mem      [int unsigned];
  logic        expect_valid;
  word_t       expect_data;
  int unsigned cycles;
  int unsigned reads;
  int unsigned checked;
  int unsigned held_checks;
  int unsigned num_cycles;

  function automatic word_t random_word();
    word_t value;
    for (int unsigned part = 0; part < (Width + 31) / 32; part++) begin
      value = (value << 32) | word_t'($urandom);
    end
    return value;
  endfunction

  // Check the held read word, then drive a random read and write
  task automatic step(int unsigned read_pct, int unsigned write_pct);
    @(negedge clk);
    if (expect_valid) begin
      if (rdata !== expect_data) begin
        $error("cycle %0d: read %h, expected %h", cycles, rdata, expect_data);
        errors++;
      end else begin
        checked++;
        if (!re) begin
          held_checks++;
        end
      end
    end
    re    = $urandom_range(99) < read_pct;
    we    = $urandom_range(99) < write_pct;
    raddr = addr_t'($urandom_range(Depth - 1));
    waddr = addr_t'($urandom_range(Depth - 1));
    wdata = random_word();
    if (re && we && raddr == waddr) begin
      waddr = raddr + addr_t'(1);
    end
    if (re) begin
      reads++;
      expect_valid = ref_mem.exists(int'(raddr));
      if (expect_valid) begin
        expect_data = ref_mem[int'(raddr)];
      end
    end
    if (we) begin
      ref_mem[int'(waddr)] = wdata;
    end
    cycles++;
    if (cycles % ProgressCycles == 0) begin
      $display("[%0t] %0d cycles, %0d reads, %0d checked, %0d errors", $time, cycles, reads,
               checked, errors);
    end
  endtask

  initial begin
    string failure;
    num_cycles = cycles_per_mix(50000);
    $display("Queue RAM test: Width %0d, Depth %0d, tiles %0d, %0d cycles per mix", Width, Depth,
             UseTiles, num_cycles);
    cycles       = 0;
    reads        = 0;
    checked      = 0;
    held_checks  = 0;
    errors       = 0;
    expect_valid = 1'b0;
    re           = 1'b0;
    we           = 1'b0;
    raddr        = '0;
    waddr        = '0;
    wdata        = '0;
    hold_reset(4);

    $display("[%0t] phase fill", $time);
    for (int unsigned i = 0; i < num_cycles; i++) step(20, 90);
    $display("[%0t] phase mixed", $time);
    for (int unsigned i = 0; i < num_cycles; i++) step(60, 60);
    $display("[%0t] phase sparse reads", $time);
    for (int unsigned i = 0; i < num_cycles; i++) step(10, 40);

    @(negedge clk);
    $display("%0d cycles, %0d reads, %0d checked, %0d held words checked", cycles, reads, checked,
             held_checks);
    failure = $sformatf("%0d errors, %0d checked", errors, checked);
    finish_test(errors == 0 && checked > num_cycles && held_checks > 0, failure);
  end

endmodule

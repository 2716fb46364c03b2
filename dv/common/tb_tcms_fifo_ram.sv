// RAM FIFO testbench

module tb_tcms_fifo_ram #(
    parameter int unsigned Depth    = 32,
    parameter bit          UseTiles = 1'b1
);

  localparam int unsigned DataWidth = 192;
  localparam int unsigned CountWidth = $clog2(Depth) + 1;
  localparam int unsigned ProgressCycles = 50000;

  typedef logic [DataWidth-1:0] data_t;

  logic                   clk;
  logic                   rst_n;
  logic  [           1:0] push;
  data_t                  push_data  [2];
  logic                   pop;
  data_t                  head_data;
  logic  [           1:0] head_valid;
  logic  [CountWidth-1:0] count;
  logic  [CountWidth-1:0] free;

  tcms_fifo_ram #(
      .T       (data_t),
      .Depth   (Depth),
      .UseTiles(UseTiles)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_i      (push),
      .push_data_i (push_data),
      .pop_i       (pop),
      .head_data_o (head_data),
      .head_valid_o(head_valid),
      .count_o     (count),
      .free_o      (free)
  );

  // Reference queue
  data_t       model_q     [$];
  data_t       next_data;
  int unsigned cycles;
  int unsigned pushed;
  int unsigned popped;
  int unsigned full_cycles;
  int unsigned ram_cycles;
  int unsigned errors;
  int unsigned num_cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Make each entry distinct in every 64-bit tile column
  function automatic data_t make_data(data_t seq);
    data_t value;
    for (int unsigned part = 0; part < DataWidth / 32; part++) begin
      value[part*32+:32] = 32'($urandom) ^ 32'(seq);
    end
    return value;
  endfunction

  // Compare every output with the reference
  task automatic check_outputs();
    int unsigned expect_count;
    expect_count = model_q.size();
    if (count !== CountWidth'(expect_count) || free !== CountWidth'(Depth - expect_count)) begin
      $error("cycle %0d: count %0d free %0d, expected %0d and %0d", cycles, count, free,
             expect_count, Depth - expect_count);
      errors++;
    end
    for (int i = 0; i < 2; i++) begin
      if (head_valid[i] !== (expect_count > i)) begin
        $error("cycle %0d: head_valid[%0d] is %b with %0d entries", cycles, i, head_valid[i],
               expect_count);
        errors++;
      end
    end
    if (expect_count > 0 && head_data !== model_q[0]) begin
      $error("cycle %0d: head_data is %h, expected %h", cycles, head_data, model_q[0]);
      errors++;
    end
  endtask

  // Drive random pushes and one pop within the legal counts
  task automatic drive(int unsigned push_pct, int unsigned pop_pct);
    int unsigned pushes;
    int unsigned room;
    logic        pop_now;
    pushes  = 0;
    room    = Depth - model_q.size();
    pop_now = model_q.size() > 0 && $urandom_range(99) < pop_pct;
    for (int i = 0; i < 2; i++) begin
      if (pushes == i && room > i && $urandom_range(99) < push_pct) begin
        pushes++;
      end
    end
    pop = pop_now;
    for (int i = 0; i < 2; i++) begin
      push_data[i] = data_t'(make_data(data_t'(i)));
      push[i]      = pushes > i;
    end
    if (pop_now) begin
      void'(model_q.pop_front());
    end
    for (int i = 0; i < pushes; i++) begin
      push_data[i] = make_data(next_data);
      model_q.push_back(push_data[i]);
      next_data++;
    end
    pushed += pushes;
    popped += int'(pop_now);
  endtask

  task automatic phase(string name, int unsigned length, int unsigned push_pct,
                       int unsigned pop_pct);
    $display("[%0t] phase %s: %0d cycles", $time, name, length);
    for (int unsigned i = 0; i < length; i++) begin
      @(negedge clk);
      check_outputs();
      if (model_q.size() == Depth) begin
        full_cycles++;
      end
      if (u_dut.ram_count_q != '0) begin
        ram_cycles++;
      end
      drive(push_pct, pop_pct);
      cycles++;
      if (cycles % ProgressCycles == 0) begin
        $display("[%0t] %0d cycles, %0d pushed, %0d popped, %0d errors", $time, cycles, pushed,
                 popped, errors);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", num_cycles)) begin
      num_cycles = 100000;
    end
    $display("RAM FIFO test: Depth %0d, tiles %0d, %0d cycles per mix", Depth, UseTiles,
             num_cycles);
    cycles      = 0;
    pushed      = 0;
    popped      = 0;
    full_cycles = 0;
    ram_cycles  = 0;
    errors      = 0;
    next_data   = data_t'($urandom);
    push        = '0;
    pop         = 1'b0;
    push_data   = '{default: '0};
    rst_n       = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    phase("balanced", num_cycles, 35, 70);
    phase("filling", num_cycles / 4, 90, 40);
    phase("draining", num_cycles / 4, 20, 90);
    phase("full rate", num_cycles, 100, 100);
    phase("one push per pop", num_cycles, 50, 100);
    phase("bursts", num_cycles / 2, 50, 50);

    // Reset with entries inside, then run again from empty
    $display("[%0t] reset", $time);
    @(negedge clk);
    push  = '0;
    pop   = 1'b0;
    rst_n = 1'b0;
    model_q.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    phase("after reset", num_cycles / 4, 60, 60);

    @(negedge clk);
    check_outputs();
    $display("%0d cycles, %0d pushed, %0d popped, %0d cycles full, %0d cycles with RAM entries",
             cycles, pushed, popped, full_cycles, ram_cycles);
    if (errors == 0 && popped > 0 && full_cycles > 0 && ram_cycles > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d cycles full, %0d cycles with RAM entries", errors,
               full_cycles, ram_cycles);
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

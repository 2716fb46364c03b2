// Dual-port FIFO testbench

module tb_tcms_fifo #(
    parameter int unsigned Depth = 8
);

  localparam int unsigned DataWidth = 24;
  localparam int unsigned CountWidth = $clog2(Depth) + 1;
  localparam int unsigned ProgressCycles = 50000;

  typedef logic [DataWidth-1:0] data_t;

  logic                   clk;
  logic                   rst_n;
  logic  [           1:0] push;
  data_t                  push_data  [2];
  logic  [           1:0] pop;
  data_t                  head_data  [2];
  logic  [           1:0] head_valid;
  logic  [CountWidth-1:0] count;
  logic  [CountWidth-1:0] free;

  tcms_fifo #(
      .T    (data_t),
      .Depth(Depth)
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
  int unsigned errors;
  int unsigned num_cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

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
      end else if (expect_count > i && head_data[i] !== model_q[i]) begin
        $error("cycle %0d: head_data[%0d] is %h, expected %h", cycles, i, head_data[i], model_q[i]);
        errors++;
      end
    end
  endtask

  // Drive random pushes and pops within the legal counts
  task automatic drive(int unsigned push_pct, int unsigned pop_pct);
    int unsigned pushes;
    int unsigned pops;
    int unsigned room;
    pushes = 0;
    pops   = 0;
    room   = Depth - model_q.size();
    for (int i = 0; i < 2; i++) begin
      if (pushes == i && room > i && $urandom_range(99) < push_pct) begin
        pushes++;
      end
      if (pops == i && model_q.size() > i && $urandom_range(99) < pop_pct) begin
        pops++;
      end
    end
    push = '0;
    pop  = '0;
    for (int i = 0; i < 2; i++) begin
      push_data[i] = data_t'($urandom);
      push[i]      = pushes > i;
      pop[i]       = pops > i;
    end
    for (int i = 0; i < pops; i++) begin
      void'(model_q.pop_front());
    end
    for (int i = 0; i < pushes; i++) begin
      push_data[i] = next_data;
      model_q.push_back(next_data);
      next_data++;
    end
    pushed += pushes;
    popped += pops;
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
    $display("FIFO test: Depth %0d, %0d cycles per mix", Depth, num_cycles);
    cycles      = 0;
    pushed      = 0;
    popped      = 0;
    full_cycles = 0;
    errors      = 0;
    next_data   = data_t'($urandom);
    push        = '0;
    pop         = '0;
    push_data   = '{default: '0};
    rst_n       = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    phase("balanced", num_cycles, 70, 70);
    phase("filling", num_cycles / 4, 90, 40);
    phase("draining", num_cycles / 4, 40, 90);
    phase("full rate", num_cycles, 100, 100);
    phase("bursts", num_cycles / 2, 50, 50);

    // Reset with entries inside, then run again from empty
    $display("[%0t] reset", $time);
    @(negedge clk);
    push  = '0;
    pop   = '0;
    rst_n = 1'b0;
    model_q.delete();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    phase("after reset", num_cycles / 4, 80, 60);

    @(negedge clk);
    check_outputs();
    $display("%0d cycles, %0d pushed, %0d popped, %0d cycles full", cycles, pushed, popped,
             full_cycles);
    if (errors == 0 && popped > 0 && full_cycles > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors, %0d cycles full", errors, full_cycles);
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

// Common FIFO testbench reference and phases

  localparam int unsigned ProgressCycles = 50000;

  // Reference queue
  data_t       model_q     [$];
  data_t       next_data;
  int unsigned cycles;
  int unsigned pushed;
  int unsigned popped;
  int unsigned full_cycles;
  int unsigned num_cycles;

  // Compare the count, the free space and the head valid bits with the reference
  task automatic check_occupancy();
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
  endtask

  // Clear the counts and inputs, then leave reset
  task automatic start_test();
    cycles      = 0;
    pushed      = 0;
    popped      = 0;
    full_cycles = 0;
    errors      = 0;
    next_data   = data_t'($urandom);
    push        = '0;
    pop         = '0;
    push_data   = '{default: '0};
    hold_reset(4);
  endtask

  // Run one mix. The testbench supplies check_outputs, count_cycle and drive.
  task automatic phase(string name, int unsigned length, int unsigned push_pct,
                       int unsigned pop_pct);
    $display("[%0t] phase %s: %0d cycles", $time, name, length);
    for (int unsigned i = 0; i < length; i++) begin
      @(negedge clk);
      check_outputs();
      count_cycle();
      drive(push_pct, pop_pct);
      cycles++;
      if (cycles % ProgressCycles == 0) begin
        $display("[%0t] %0d cycles, %0d pushed, %0d popped, %0d errors", $time, cycles, pushed,
                 popped, errors);
      end
    end
  endtask

  // Reset with entries inside, then run again from empty
  task automatic reset_with_entries(int unsigned push_pct, int unsigned pop_pct);
    $display("[%0t] reset", $time);
    @(negedge clk);
    push = '0;
    pop  = '0;
    model_q.delete();
    hold_reset(2);
    phase("after reset", num_cycles / 4, push_pct, pop_pct);
  endtask

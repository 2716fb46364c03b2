// Dual-port FIFO testbench

module tb_tcms_fifo #(
    parameter int unsigned Depth = 8
);

  localparam int unsigned DataWidth = 24;
  localparam int unsigned CountWidth = $clog2(Depth) + 1;

  typedef logic [DataWidth-1:0] data_t;

  `include "tb_tcms_common.svh"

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
      .test_en_i   (1'b0),
      .push_i      (push),
      .push_data_i (push_data),
      .pop_i       (pop),
      .head_data_o (head_data),
      .head_valid_o(head_valid),
      .count_o     (count),
      .free_o      (free)
  );

  tcms_tb_watchdog u_watchdog (.clk_i(clk));

  `include "tb_tcms_fifo_common.svh"

  // Compare every output with the reference
  task automatic check_outputs();
    check_occupancy();
    for (int i = 0; i < 2; i++) begin
      if (model_q.size() > i && head_valid[i] === 1'b1 && head_data[i] !== model_q[i]) begin
        $error("cycle %0d: head_data[%0d] is %h, expected %h", cycles, i, head_data[i], model_q[i]);
        errors++;
      end
    end
  endtask

  task automatic count_cycle();
    if (model_q.size() == Depth) begin
      full_cycles++;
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

  initial begin
    string failure;
    num_cycles = cycles_per_mix(100000);
    $display("FIFO test: Depth %0d, %0d cycles per mix", Depth, num_cycles);
    start_test();

    phase("balanced", num_cycles, 70, 70);
    phase("filling", num_cycles / 4, 90, 40);
    phase("draining", num_cycles / 4, 40, 90);
    phase("full rate", num_cycles, 100, 100);
    phase("bursts", num_cycles / 2, 50, 50);
    reset_with_entries(80, 60);

    @(negedge clk);
    check_outputs();
    $display("%0d cycles, %0d pushed, %0d popped, %0d cycles full", cycles, pushed, popped,
             full_cycles);
    failure = $sformatf("%0d errors, %0d cycles full", errors, full_cycles);
    finish_test(errors == 0 && popped > 0 && full_cycles > 0, failure);
  end

endmodule

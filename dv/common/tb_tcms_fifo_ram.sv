// RAM FIFO testbench

module tb_tcms_fifo_ram #(
    parameter int unsigned Depth    = 32,
    parameter bit          UseTiles = 1'b1
);

  localparam int unsigned DataWidth = 192;
  localparam int unsigned CountWidth = $clog2(Depth) + 1;

  typedef logic [DataWidth-1:0] data_t;

  `include "tb_tcms_common.svh"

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

  int unsigned ram_cycles;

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
    check_occupancy();
    if (model_q.size() > 0 && head_data !== model_q[0]) begin
      $error("cycle %0d: head_data is %h, expected %h", cycles, head_data, model_q[0]);
      errors++;
    end
  endtask

  task automatic count_cycle();
    if (model_q.size() == Depth) begin
      full_cycles++;
    end
    if (u_dut.ram_count_q != '0) begin
      ram_cycles++;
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

  initial begin
    string failure;
    num_cycles = cycles_per_mix(100000);
    $display("RAM FIFO test: Depth %0d, tiles %0d, %0d cycles per mix", Depth, UseTiles,
             num_cycles);
    ram_cycles = 0;
    start_test();

    phase("balanced", num_cycles, 35, 70);
    phase("filling", num_cycles / 4, 90, 40);
    phase("draining", num_cycles / 4, 20, 90);
    phase("full rate", num_cycles, 100, 100);
    phase("one push per pop", num_cycles, 50, 100);
    phase("bursts", num_cycles / 2, 50, 50);
    reset_with_entries(60, 60);

    @(negedge clk);
    check_outputs();
    $display("%0d cycles, %0d pushed, %0d popped, %0d cycles full, %0d cycles with RAM entries",
             cycles, pushed, popped, full_cycles, ram_cycles);
    failure = $sformatf("%0d errors, %0d cycles full, %0d cycles with RAM entries", errors,
                        full_cycles, ram_cycles);
    finish_test(errors == 0 && popped > 0 && full_cycles > 0 && ram_cycles > 0, failure);
  end

endmodule

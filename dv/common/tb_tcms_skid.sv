// Skid buffer testbench

module tb_tcms_skid;

  localparam int unsigned DataWidth = 20;
  localparam int unsigned ProgressCycles = 50000;
  localparam int unsigned FullRateCycles = 1000;

  typedef logic [DataWidth-1:0] data_t;

  `include "tb_tcms_common.svh"

  logic  in_valid;
  logic  in_ready;
  data_t in_data;
  logic  out_valid;
  logic  out_ready;
  data_t out_data;

  tcms_skid #(
      .T(data_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_en_i  (1'b0),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  tcms_tb_watchdog u_watchdog (.clk_i(clk));

  // Reference queue of accepted items
  data_t       model_q    [$];
  data_t       next_data;
  int unsigned cycles;
  int unsigned sent;
  int unsigned received;
  int unsigned stalls;
  int unsigned num_cycles;

  // Take the handshakes of one edge into the reference
  task automatic sample (output bit in_fire);
    in_fire = in_valid && in_ready;
    if (out_valid && out_ready) begin
      if (model_q.size() == 0) begin
        $error("cycle %0d: output %h with nothing accepted", cycles, out_data);
        errors++;
      end else begin
        if (out_data !== model_q[0]) begin
          $error("cycle %0d: output %h, expected %h", cycles, out_data, model_q[0]);
          errors++;
        end
        void'(model_q.pop_front());
      end
      received++;
    end
    if (in_fire) begin
      model_q.push_back(in_data);
      sent++;
    end
  endtask

  // Run one mix, holding the input while it waits for ready
  task automatic phase(string name, int unsigned length, int unsigned valid_pct,
                       int unsigned ready_pct, bit count_stalls);
    bit in_fire;
    $display("[%0t] phase %s: %0d cycles", $time, name, length);
    for (int unsigned i = 0; i < length; i++) begin
      @(posedge clk);
      sample (in_fire);
      if (count_stalls && i >= 4 && in_valid && !in_fire) begin
        stalls++;
      end
      @(negedge clk);
      if (in_fire) begin
        next_data++;
      end
      if (!in_valid || in_fire) begin
        in_valid = $urandom_range(99) < valid_pct;
        in_data  = next_data;
      end
      out_ready = $urandom_range(99) < ready_pct;
      cycles++;
      if (cycles % ProgressCycles == 0) begin
        $display("[%0t] %0d cycles, %0d sent, %0d received, %0d errors", $time, cycles, sent,
                 received, errors);
      end
    end
  endtask

  initial begin
    string failure;
    num_cycles = cycles_per_mix(100000);
    $display("Skid buffer test: %0d cycles per mix", num_cycles);
    cycles    = 0;
    sent      = 0;
    received  = 0;
    stalls    = 0;
    errors    = 0;
    next_data = data_t'($urandom);
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    hold_reset(4);

    phase("random", num_cycles, 70, 70, 1'b0);
    phase("backpressure", num_cycles / 2, 90, 30, 1'b0);
    phase("full rate", FullRateCycles, 100, 100, 1'b1);
    phase("drain", 16, 0, 100, 1'b0);

    $display("%0d cycles, %0d sent, %0d received, %0d stalls at full rate", cycles, sent, received,
             stalls);
    if (model_q.size() != 0) begin
      $error("%0d accepted items never left", model_q.size());
      errors++;
    end
    if (stalls != 0) begin
      $error("input stalled %0d times with the output always ready", stalls);
      errors++;
    end
    failure = $sformatf("%0d errors", errors);
    finish_test(errors == 0 && received > 0, failure);
  end

endmodule

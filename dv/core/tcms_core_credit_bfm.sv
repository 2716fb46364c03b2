// Report credit return model

module tcms_core_credit_bfm
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  result_t                       result_i,
    output logic            [SlotWidth:0] credit_return_o,
    input  logic                          hold_i,
    input  int unsigned                   min_delay_i,
    input  int unsigned                   max_delay_i,
    output int unsigned                   outstanding_o,
    output longint unsigned               returned_o
);

  longint unsigned cycle;
  longint unsigned due         [$];
  int unsigned     outstanding;
  longint unsigned returned;

  assign outstanding_o = outstanding;
  assign returned_o    = returned;

  initial begin
    credit_return_o = '0;
  end

  // Queue one credit per result and return the due ones, at most one per slot
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due.delete();
      outstanding = 0;
      returned    = 0;
      cycle       = 0;
      credit_return_o <= '0;
    end else begin
      int unsigned count;
      int unsigned delay;

      cycle++;
      for (int s = 0; s < NumSlots; s++) begin
        if (result_i.valid[s] === 1'b1) begin
          delay = min_delay_i;
          if (max_delay_i > min_delay_i) begin
            delay = min_delay_i + $urandom_range(max_delay_i - min_delay_i);
          end
          due.push_back(cycle + delay);
          outstanding++;
        end
      end

      // Count the credits held by the core against the report FIFO depth
      if (outstanding > ReportFifoDepth) begin
        $error("credit: %0d results outstanding, more than the %0d credits", outstanding,
               ReportFifoDepth);
      end

      count = 0;
      while (!hold_i && count < NumSlots && due.size() > 0 && due[0] <= cycle) begin
        void'(due.pop_front());
        count++;
      end
      outstanding -= count;
      returned += count;
      credit_return_o <= (SlotWidth + 1)'(count);
    end
  end

endmodule

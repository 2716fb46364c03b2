// Top-level testbench package

package tcms_top_tb_pkg;

  `include "tcms_reg_map.svh"

  // Identification
  localparam logic [31:0] BlockId = 32'h54434D53;
  localparam int unsigned BlockVersion = 1;

  // Register map membership
  function automatic bit reg_mapped(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word <= RegMode) begin
      return 1'b1;
    end
    if (word >= RegKeyMask0 && word <= RegLastEpoch) begin
      return 1'b1;
    end
    return word >= RegUpdates && word <= RegDrainErrors;
  endfunction

  function automatic bit reg_read_clear(logic [11:0] addr);
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    return word >= RegUpdates && word <= RegDrainErrors;
  endfunction

  // Messages and the error count. Class methods are called, not copied into
  // every caller, which keeps the Verilator build of the testbench small.
  class tb_log;
    static int unsigned errors = 0;
    static int unsigned message_limit = 30;

    static function void fail(longint unsigned cycle, string text);
      if (errors < message_limit) begin
        $error("[cycle %0d] %s", cycle, text);
      end
      errors++;
    endfunction

    static function void note(longint unsigned cycle, string text);
      $display("[cycle %0d] %s", cycle, text);
    endfunction

    static function void check_register(longint unsigned cycle, string name, logic [31:0] data,
                                        logic [31:0] expected, logic [31:0] mask);
      if ((data & mask) !== (expected & mask)) begin
        fail(cycle, $sformatf(
             "%s reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, data, expected, mask));
      end
    endfunction
  endclass

  // Small deterministic generator, the same in every simulator
  class tb_random;
    protected int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h9E3779B9 : seed;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Value in 0 .. limit-1
    function int unsigned below(int unsigned limit);
      longint unsigned wide;
      if (limit == 0) begin
        return 0;
      end
      wide = longint'(next()) * longint'(limit);
      return int'(wide >> 32);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function real uniform();
      return (real'(next()) + 0.5) / 4294967296.0;
    endfunction

    function logic [127:0] key();
      return {next(), next(), next(), next()};
    endfunction
  endclass

  // Zipf sampler over a fixed number of flows by inverse distribution
  class tb_zipf;
    protected real cdf[];
    protected int unsigned flows;

    function new(int unsigned flow_count, real skew);
      real total;
      flows = flow_count;
      cdf   = new[flow_count];
      total = 0.0;
      for (int unsigned k = 0; k < flow_count; k++) begin
        total += 1.0 / (real'(k + 1) ** skew);
        cdf[k] = total;
      end
      for (int unsigned k = 0; k < flow_count; k++) begin
        cdf[k] = cdf[k] / total;
      end
    endfunction

    function int unsigned sample (real draw);
      int unsigned low;
      int unsigned high;
      int unsigned middle;
      low  = 0;
      high = flows - 1;
      while (low < high) begin
        middle = (low + high) / 2;
        if (cdf[middle] < draw) begin
          low = middle + 1;
        end else begin
          high = middle;
        end
      end
      return low;
    endfunction
  endclass

  // Scatter a flow number over a 128-bit key, one to one
  function automatic logic [127:0] flow_key(int unsigned flow, int unsigned salt);
    logic [31:0] mixed;
    mixed = (flow + salt) * 32'h9E3779B1;
    mixed = mixed ^ (mixed >> 15);
    return {mixed ^ 32'h5A17C3E1, flow, ~mixed, salt ^ 32'h0C0FFEE0};
  endfunction

endpackage

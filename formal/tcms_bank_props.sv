// Bank RAM port properties for simulation

`include "tcms_assert.svh"

module tcms_bank_props
  import tcms_cfg_pkg::*;
  import tcms_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic  [1:0] update_read_i,
    input logic  [1:0] drain_read_i,
    input logic  [1:0] we_i,
    input pair_t [1:0] raddr_i,
    input pair_t [1:0] waddr_i
);

  for (genvar k = 0; k < 2; k++) begin : g_copy
    `TCMS_ASSERT(UpdateReadNotWritten_A, update_read_i[k] && we_i[k] |-> waddr_i[k] != raddr_i[k])
    `TCMS_ASSERT(DrainReadNotWritten_A, drain_read_i[k] && we_i[k] |-> waddr_i[k] != raddr_i[k])
  end

endmodule

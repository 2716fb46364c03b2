// LPM stem hashes

`include "tcms_assert.svh"

module tcms_lpm_hash
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_en_i,
    // Stage I
    input  op_t                       op_i,
    input  level_range_t [Levels-1:0] ranges_i,
    // Stage H, registered
    output level_hash_t  [Levels-1:0] hash_o
);

endmodule

// LPM node segment

`include "tcms_assert.svh"

module tcms_lpm_segment
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
#(
    parameter int unsigned Index = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_en_i,
    input  level_range_t [Levels-1:0] ranges_i,
    input  logic         [Levels-1:0] level_active_i,
    // Stage H
    input  op_t                       op_h_i,
    input  level_hash_t  [Levels-1:0] hash_h_i,
    input  write_desc_t               write_i,
    // Stage C
    input  op_t                       op_c_i,
    // Stage P, registered
    output segment_result_t           result_o,
    output node_probe_t               probe_o
);

endmodule

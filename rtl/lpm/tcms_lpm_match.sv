// LPM deepest match and route hash

`include "tcms_assert.svh"

module tcms_lpm_match
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            test_en_i,
    // Stage P
    input  op_t                             op_p_i,
    input  level_match_t    [  Levels-1:0]  direct_i,
    input  segment_result_t [Segments-1:0]  segments_i,
    input  default_route_t                  default_i,
    // Stage R, registered
    output route_req_t                      req_o
);

endmodule

// LPM direct levels and default route

`include "tcms_assert.svh"

module tcms_lpm_direct
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      test_en_i,
    // Stage H
    input  op_t                       op_h_i,
    input  logic         [Levels-1:0] level_active_i,
    input  write_desc_t               write_i,
    // Stage C
    input  op_t                       op_c_i,
    // Stage P, registered
    output level_match_t [Levels-1:0] match_o,
    output default_route_t            default_o,
    output bitmap_t                   probe_bitmap_o
);

endmodule

// LPM route table

`include "tcms_assert.svh"

module tcms_lpm_route
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          test_en_i,
    // Stage R
    input  route_req_t    req_i,
    input  write_desc_t   write_i,
    // Cycle t + L, registered
    output route_result_t result_o
);

endmodule

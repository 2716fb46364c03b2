// LPM registers

`include "tcms_assert.svh"

module tcms_lpm_regs
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                test_en_i,
    // APB4 slave
    input  logic           [ApbAddrWidth-1:0]   paddr_i,
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic           [    RegWidth-1:0]   pwdata_i,
    output logic           [    RegWidth-1:0]   prdata_o,
    output logic                                pready_o,
    output logic                                pslverr_o,
    output logic                                irq_o,
    // Commands and ranges
    output cmd_t                                cmd_o,
    output level_range_t   [      Levels-1:0]   ranges_o,
    // Engine status
    input  logic                                ready_i,
    input  logic                                busy_i,
    input  result_t                             result_i,
    input  logic                                done_i,
    input  logic                                full_i,
    input  logic                                not_found_i,
    input  logic                                bubble_i,
    input  node_count_t    [      Levels-1:0]   node_counts_i,
    input  segment_count_t [    Segments-1:0]   segment_counts_i,
    input  route_count_t                        route_count_i,
    input  logic                                default_set_i,
    // Lookup outcomes, cycle t + L
    input  route_result_t                       route_result_i
);

endmodule

// LPM command engine

`include "tcms_assert.svh"

module tcms_lpm_engine
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              test_en_i,
    // Commands and status
    input  cmd_t                              cmd_i,
    input  level_range_t   [  Levels-1:0]     ranges_i,
    output logic                              ready_o,
    output logic                              busy_o,
    output result_t                           result_o,
    output logic                              done_o,
    output logic                              full_o,
    output logic                              not_found_o,
    output logic                              bubble_o,
    // Ops into the pipeline
    input  logic                              accept_i,
    output logic                              op_valid_o,
    output op_t                               op_o,
    output logic                              hold_o,
    output write_desc_t                       write_o,
    // Probe results
    input  op_t                               op_h_i,
    input  level_hash_t    [  Levels-1:0]     hash_h_i,
    input  op_t                               op_p_i,
    input  node_probe_t                       node_probe_i,
    input  bitmap_t                           direct_probe_i,
    input  route_result_t                     route_result_i,
    // Table state
    output logic           [  Levels-1:0]     level_active_o,
    output node_count_t    [  Levels-1:0]     node_counts_o,
    output segment_count_t [Segments-1:0]     segment_counts_o,
    output route_count_t                      route_count_o,
    output logic                              default_set_o
);

endmodule

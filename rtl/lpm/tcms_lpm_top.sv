// LPM lookup top level

`include "tcms_assert.svh"

module tcms_lpm_top
  import tcms_lpm_cfg_pkg::*;
  import tcms_lpm_pkg::*;
#(
    localparam int unsigned ApbStrbWidth = RegWidth / 8,
    localparam int unsigned ApbProtWidth = 3
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    test_en_i,
    // Lookups
    input  logic                    lkp_valid_i,
    output logic                    lkp_ready_o,
    input  logic [    KeyWidth-1:0] lkp_key_i,
    // Responses
    output logic                    rsp_valid_o,
    output logic                    rsp_hit_o,
    output logic                    rsp_default_o,
    output logic [ LengthWidth-1:0] rsp_length_o,
    output logic [NextHopWidth-1:0] rsp_next_hop_o,
    // Registers
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [    RegWidth-1:0] pwdata_i,
    input  logic [ApbStrbWidth-1:0] pstrb_i,
    input  logic [ApbProtWidth-1:0] pprot_i,
    output logic [    RegWidth-1:0] prdata_o,
    output logic                    pready_o,
    output logic                    pslverr_o,
    output logic                    irq_o
);

endmodule

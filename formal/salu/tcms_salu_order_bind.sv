// Order checks bound to the stage top

`ifndef TCMS_SALU_NETLIST

bind tcms_salu_top tcms_salu_order_sva u_order_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_ready_o (req_ready_o),
    .req_index_i (req_index_i),
    .req_prog_i  (req_prog_i),
    .req_a_i     (req_a_i),
    .req_b_i     (req_b_i),
    .rsp_valid_o (rsp_valid_o),
    .rsp_result_o(rsp_result_o),
    .rsp_pred_o  (rsp_pred_o),
    .rsp_error_o (rsp_error_o),
    .paddr_i     (paddr_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .pwdata_i    (pwdata_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .array_ready (array_ready),
    .busy        (busy),
    .cpu_rdata   (cpu_rdata)
);

`endif

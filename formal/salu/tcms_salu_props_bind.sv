// Stateful stage property binding

bind tcms_salu_top tcms_salu_props u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_valid_i   (req_valid_i),
    .req_ready_i   (req_ready_o),
    .paddr_i       (paddr_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .pwdata_i      (pwdata_i),
    .prdata_i      (prdata_o),
    .pready_i      (pready_o),
    .pslverr_i     (pslverr_o),
    .status_ready_i(array_ready),
    .status_busy_i (busy),
    .int_status_i  (u_regs.int_visible),
    .cpu_rdata_i   (cpu_rdata),
    .bubble_i      (bubble),
    .cpu_enter_i   (cpu_op.valid),
    .ram_re_i      (u_array.u_ram.re_i),
    .ram_raddr_i   (u_array.u_ram.raddr_i),
    .ram_we_i      (u_array.u_ram.we_i),
    .ram_waddr_i   (u_array.u_ram.waddr_i),
    .ram_clr_i     (u_array.u_ram.clr_i),
    .ram_clr_addr_i(u_array.u_ram.clr_addr_i)
);

// Lookup under test

  // The including testbench declares every signal connected here
  tcms_lpm_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .test_en_i     (test_en),
      .lkp_valid_i   (lkp_valid),
      .lkp_ready_o   (lkp_ready),
      .lkp_key_i     (lkp_key),
      .rsp_valid_o   (rsp_valid),
      .rsp_hit_o     (rsp_hit),
      .rsp_default_o (rsp_default),
      .rsp_length_o  (rsp_length),
      .rsp_next_hop_o(rsp_next_hop),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq)
  );

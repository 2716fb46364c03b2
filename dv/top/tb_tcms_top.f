// Block-level testbench
+incdir+dv/top
dv/model/tcms_ref_pkg.sv
dv/model/tcms_ref_top_pkg.sv
dv/top/tcms_top_tb_pkg.sv
dv/top/tcms_enable_probe.sv
dv/top/tcms_axis_lane_bfm.sv
dv/top/tcms_apb_bfm.sv
dv/top/tcms_axi_mem_bfm.sv
dv/top/tcms_report_sink.sv
dv/top/tb_tcms_top.sv

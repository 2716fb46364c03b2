// LPM lookup top-level testbench
+incdir+dv/lpm/top
dv/lpm/model/tcms_lpm_ref_pkg.sv
dv/salu/top/tcms_salu_enable_probe.sv
dv/common/tcms_tb_watchdog.sv
dv/lpm/top/tb_tcms_lpm_top.sv

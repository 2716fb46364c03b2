// LPM hash testbench
+incdir+dv/common
dv/common/tcms_tb_watchdog.sv
dv/lpm/model/tcms_lpm_ref_pkg.sv
dv/lpm/unit/tb_tcms_lpm_hash.sv

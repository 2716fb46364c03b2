// LPM command engine testbench
+incdir+dv/common
dv/common/tcms_tb_watchdog.sv
dv/lpm/unit/tb_tcms_lpm_engine.sv

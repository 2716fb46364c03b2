// Hash testbench
+incdir+dv/common
dv/common/tcms_tb_watchdog.sv
dv/unit/tb_tcms_hash.sv

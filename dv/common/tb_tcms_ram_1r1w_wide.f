// Queue RAM wrapper testbench
+incdir+dv/common
dv/common/tcms_tb_watchdog.sv
dv/common/tb_tcms_ram_1r1w_wide.sv

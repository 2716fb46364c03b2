// Register block testbench
+incdir+dv/common
+incdir+dv/top
dv/common/tcms_tb_watchdog.sv
dv/unit/tb_tcms_regs.sv

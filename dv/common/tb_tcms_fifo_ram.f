// RAM FIFO testbench
+incdir+dv/common
dv/common/tcms_tb_watchdog.sv
dv/common/tb_tcms_fifo_ram.sv

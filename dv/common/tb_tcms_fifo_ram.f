// RAM FIFO testbench
+incdir+dv/common
dv/common/tb_tcms_fifo_ram.sv

// FIFO testbench
+incdir+dv/common
dv/common/tb_tcms_fifo.sv

// FIFO testbench
dv/common/tb_tcms_fifo.sv

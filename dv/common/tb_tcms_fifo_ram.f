// RAM FIFO testbench
dv/common/tb_tcms_fifo_ram.sv

// Queue RAM wrapper testbench
dv/common/tb_tcms_ram_1r1w_wide.sv

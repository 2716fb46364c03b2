// Skid buffer testbench
dv/common/tb_tcms_skid.sv

// Epoch manager testbench
dv/unit/tb_tcms_epoch.sv

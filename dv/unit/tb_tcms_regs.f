// Register block testbench
dv/unit/tb_tcms_regs.sv

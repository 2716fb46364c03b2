// Drain testbench
dv/unit/tb_tcms_drain.sv

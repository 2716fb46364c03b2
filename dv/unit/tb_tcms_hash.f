// Hash testbench
dv/unit/tb_tcms_hash.sv

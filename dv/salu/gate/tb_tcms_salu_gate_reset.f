// Stage reset check from unknown state
dv/salu/gate/tb_tcms_salu_gate_reset.sv

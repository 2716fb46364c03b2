// Reset check from unknown state
dv/gate/tb_tcms_gate_reset.sv

// LPM lookup reset check from unknown state
dv/lpm/gate/tb_tcms_lpm_gate_reset.sv

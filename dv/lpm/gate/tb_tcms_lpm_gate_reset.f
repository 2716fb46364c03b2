// LPM lookup reset check from unknown state
+incdir+dv/lpm/top
dv/common/tcms_gate_reset_probes.sv
dv/lpm/gate/tb_tcms_lpm_gate_reset.sv

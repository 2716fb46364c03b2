// Reset check from unknown state
+incdir+dv/top
dv/common/tcms_gate_reset_probes.sv
dv/gate/tb_tcms_gate_reset.sv

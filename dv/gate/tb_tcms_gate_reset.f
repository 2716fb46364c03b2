// Reset check from unknown state
+incdir+dv/top
dv/gate/tb_tcms_gate_reset.sv

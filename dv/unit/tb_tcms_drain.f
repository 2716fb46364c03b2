// Drain testbench
+incdir+dv/common
dv/unit/tb_tcms_drain.sv

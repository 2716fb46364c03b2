// Epoch manager testbench
+incdir+dv/common
+incdir+dv/top
dv/unit/tb_tcms_epoch.sv

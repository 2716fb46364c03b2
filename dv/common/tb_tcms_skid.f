// Skid buffer testbench
+incdir+dv/common
dv/common/tb_tcms_skid.sv

// Stateful stage top-level testbench
+incdir+dv/salu/top
dv/salu/model/tcms_salu_ref_alu_pkg.sv
dv/salu/model/tcms_salu_ref_pkg.sv
dv/salu/top/tcms_salu_enable_probe.sv
dv/common/tcms_tb_watchdog.sv
dv/salu/top/tb_tcms_salu_top.sv
-f formal/salu/tcms_salu_order_sim.f
-f formal/salu/tcms_salu_props_sim.f

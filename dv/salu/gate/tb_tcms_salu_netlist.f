// Stage top-level testbench on a synthesized netlist, without the bound probes
+define+TCMS_SALU_NETLIST
+incdir+dv/salu/top
dv/salu/model/tcms_salu_ref_alu_pkg.sv
dv/salu/model/tcms_salu_ref_pkg.sv
dv/salu/top/tcms_salu_enable_probe.sv
dv/common/tcms_tb_watchdog.sv
dv/salu/top/tb_tcms_salu_top.sv

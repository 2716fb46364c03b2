// LPM lookup top-level testbench on a synthesized netlist, without the bound probes
// The enable probes are the stateful stage's, so its define leaves out their binds too
+define+TCMS_LPM_NETLIST
+define+TCMS_SALU_NETLIST
-f dv/lpm/top/tb_tcms_lpm_top.f

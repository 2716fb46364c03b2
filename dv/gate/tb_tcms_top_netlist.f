// Block-level testbench on a synthesized netlist, without the bound probes
+define+TCMS_NETLIST
-f dv/top/tb_tcms_top.f

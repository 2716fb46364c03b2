// Update core testbench, for any build
+incdir+dv/core
dv/model/tcms_ref_pkg.sv
dv/core/tcms_core_probe.sv
dv/core/tcms_core_credit_bfm.sv
dv/core/tcms_core_drain_bfm.sv
dv/core/tb_tcms_core.sv

// Core properties, bound into every core
-f formal/tcms_core_props.f

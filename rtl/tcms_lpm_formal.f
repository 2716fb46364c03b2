// LPM lookup, formal build
+incdir+rtl

// Configuration and types
rtl/lpm/tcms_lpm_cfg_pkg_formal.sv
rtl/lpm/tcms_lpm_pkg.sv

// Wrappers
rtl/tcms_clock_gate.sv
rtl/tcms_pipe_reg.sv
rtl/tcms_ram_1r1w.sv

// Units
rtl/lpm/tcms_lpm_hash.sv
rtl/lpm/tcms_lpm_direct.sv
rtl/lpm/tcms_lpm_segment.sv
rtl/lpm/tcms_lpm_match.sv
rtl/lpm/tcms_lpm_route.sv
rtl/lpm/tcms_lpm_engine.sv
rtl/lpm/tcms_lpm_regs.sv

// Top
rtl/lpm/tcms_lpm_top.sv

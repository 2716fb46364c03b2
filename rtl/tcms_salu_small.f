// Stateful stage, small build
+incdir+rtl

// Configuration and types
rtl/salu/tcms_salu_cfg_pkg_small.sv
rtl/salu/tcms_salu_pkg.sv

// Wrappers
rtl/tcms_clock_gate.sv
rtl/tcms_pipe_reg.sv
rtl/tcms_ram_1r1w.sv

// Units
rtl/salu/tcms_salu_alu.sv
rtl/salu/tcms_salu_result.sv
rtl/salu/tcms_salu_decode.sv
rtl/salu/tcms_salu_hazard.sv
rtl/salu/tcms_salu_array.sv
rtl/salu/tcms_salu_execute.sv
rtl/salu/tcms_salu_access.sv
rtl/salu/tcms_salu_regs.sv

// Top
rtl/salu/tcms_salu_top.sv

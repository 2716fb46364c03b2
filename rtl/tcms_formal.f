// Titania-CMS formal build
+incdir+rtl

// Configuration package
rtl/tcms_cfg_pkg_formal.sv

// Common packages
rtl/tcms_pkg.sv
rtl/tcms_sb_pkg.sv

// Wrappers
rtl/tcms_clock_gate.sv
rtl/tcms_pipe_reg.sv
rtl/tcms_sync.sv
rtl/tcms_skid.sv
rtl/tcms_fifo.sv
rtl/tcms_fifo_ram.sv
rtl/tcms_ram_1r1w.sv
rtl/tcms_ram_1r1w_wide.sv

// Units
rtl/tcms_intake.sv
rtl/tcms_hash.sv
rtl/tcms_sb_tags.sv
rtl/tcms_sb_match.sv
rtl/tcms_sb_issue.sv
rtl/tcms_scoreboard.sv
rtl/tcms_bank.sv
rtl/tcms_bank_ctrl.sv
rtl/tcms_update.sv
rtl/tcms_core.sv
rtl/tcms_epoch.sv
rtl/tcms_drain.sv
rtl/tcms_reporter.sv
rtl/tcms_regs.sv

// Top
rtl/tcms_top.sv

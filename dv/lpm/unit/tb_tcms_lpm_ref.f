// LPM reference model self-check
+incdir+dv/common
dv/lpm/model/tcms_lpm_ref_pkg.sv
dv/lpm/unit/tb_tcms_lpm_ref.sv

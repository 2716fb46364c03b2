dv/salu/model/tcms_salu_ref_alu_pkg.sv
dv/salu/unit/tb_tcms_salu_alu.sv

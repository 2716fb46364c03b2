dv/core/tb_tcms_update.sv

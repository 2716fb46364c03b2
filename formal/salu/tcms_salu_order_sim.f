// Order property of the stateful stage for simulation
formal/salu/tcms_salu_ref.sv
formal/salu/tcms_salu_order_sva.sv
formal/salu/tcms_salu_order_bind.sv

// Port, progress and ready properties of the stateful stage for simulation
+incdir+rtl
formal/salu/tcms_salu_props.sv
formal/salu/tcms_salu_props_bind.sv

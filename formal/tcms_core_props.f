// Core properties for simulation, after the design and the testbench
+incdir+rtl
formal/tcms_core_ref.sv
formal/tcms_bank_props.sv
formal/tcms_scoreboard_props.sv
formal/tcms_core_props.sv

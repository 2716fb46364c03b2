// Reporter testbench
dv/unit/tb_tcms_reporter.sv

+incdir+dv/common
dv/common/tcms_tb_watchdog.sv
dv/core/tb_tcms_update.sv

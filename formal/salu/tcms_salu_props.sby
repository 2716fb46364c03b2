[tasks]
control ci
ram ci
cover ci

[options]
control: mode prove
ram: mode prove
cover: mode cover
cover: depth 24
control: timeout 600
ram: timeout 300
cover: timeout 300

[engines]
control: abc pdr
ram: abc pdr
cover: smtbmc yices

[script]
control: read_slang -D FORMAL -D TCMS_SALU_PROPS_PROGRESS -D TCMS_SALU_PROPS_READY --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv formal/salu/tcms_salu_props.sv formal/salu/tcms_salu_props_bind.sv --top tcms_salu_formal -G CheckOrder=0 -G AssumeAluFit=0
ram: read_slang -D FORMAL -D TCMS_SALU_PROPS_RAM --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv formal/salu/tcms_salu_props.sv formal/salu/tcms_salu_props_bind.sv --top tcms_salu_formal -G CheckOrder=0 -G AssumeAluFit=0
cover: read_slang -D FORMAL -D TCMS_SALU_PROPS_COVER --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv formal/salu/tcms_salu_props.sv formal/salu/tcms_salu_props_bind.sv --top tcms_salu_formal -G CheckOrder=0 -G AssumeAluFit=0
# Drop the harness's own covers, which its own tasks reach
delete t:$check r:FLAVOR=cover %i a:src=*/tcms_salu_formal.sv:* %i
# Fail on a task that lost its properties or gained an assumption of the harness
select -assert-count 4 t:$check r:FLAVOR=assume %i
control: select -assert-count 12 t:$check r:FLAVOR=assert %i
ram: select -assert-count 2 t:$check r:FLAVOR=assert %i
cover: select -assert-count 5 t:$check r:FLAVOR=cover %i
prep -top tcms_salu_formal
opt_expr -mux_undef
opt_clean

[files]
rtl ../../rtl
formal/ICGx1_ASAP7_75t_R.sv ../ICGx1_ASAP7_75t_R.sv
formal/salu/tcms_salu_ref.sv tcms_salu_ref.sv
formal/salu/tcms_salu_formal.sv tcms_salu_formal.sv
formal/salu/tcms_salu_props.sv tcms_salu_props.sv
formal/salu/tcms_salu_props_bind.sv tcms_salu_props_bind.sv

[tasks]
order bmc ci
refusal bmc ci
alu_fit bmc ci
cover ci
lemmas_deep bmc deep
order_deep bmc deep
pairs_deep bmc deep
three_deep bmc deep

[options]
bmc: mode bmc
order: depth 19
lemmas_deep: depth 18
refusal: depth 15
alu_fit: depth 2
cover: mode cover
cover: depth 22
order_deep: depth 22
pairs_deep: depth 22
three_deep: depth 20
order: timeout 1200
refusal: timeout 1200
alu_fit: timeout 1200
cover: timeout 1200
deep: timeout 7200

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckRefusal=0 -G CheckArray=0 -G CheckAluInputs=0 -G CheckState=0
lemmas_deep: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckRefusal=0 -G CheckResponse=0 -G CheckCpu=0
refusal: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckResponse=0 -G CheckCpu=0 -G CheckArray=0 -G CheckAluInputs=0 -G CheckState=0
alu_fit: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckOrder=0 -G CheckAluFit=1 -G AssumeAluFit=0 -G AssumeConsistent=0
cover: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckOrder=0 -G AssumeAluFit=0 -G AssumeConsistent=0
order_deep: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckRefusal=0
pairs_deep: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckRefusal=0 -G RequestLimit=2
three_deep: read_slang -D FORMAL --no-implicit-memories -f rtl/tcms_salu_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/salu/tcms_salu_ref.sv formal/salu/tcms_salu_formal.sv --top tcms_salu_formal -G CheckRefusal=0 -G RequestLimit=3
prep -top tcms_salu_formal
# Out-of-range array selects leave x constants on mux inputs; take the other input so that they
# do not become free inputs in every step
opt_expr -mux_undef
opt_clean

[files]
rtl ../../rtl
formal/ICGx1_ASAP7_75t_R.sv ../ICGx1_ASAP7_75t_R.sv
formal/salu/tcms_salu_ref.sv tcms_salu_ref.sv
formal/salu/tcms_salu_formal.sv tcms_salu_formal.sv

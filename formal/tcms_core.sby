[tasks]
order bmc ci
order_pairs bmc ci
swap bmc ci
progress bmc ci
storage ci
cover ci
order_pairs_deep bmc deep
swap_deep bmc deep
cover_deep deep

[options]
bmc: mode bmc
order: depth 12
order_pairs: depth 18
swap: depth 16
progress: depth 34
storage: mode prove
cover: mode cover
cover: depth 18
cover_deep: mode cover
cover_deep: depth 40
order_pairs_deep: depth 22
swap_deep: depth 17
ci: timeout 1800
deep: timeout 7200

[engines]
bmc: abc bmc3
storage: abc pdr
cover: smtbmc yices
cover_deep: smtbmc yices

[script]
order: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckSwap=0 -G CheckStorage=0 -G CheckProgress=0 -G CheckReads=0
order_pairs: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckSwap=0 -G CheckStorage=0 -G CheckProgress=0 -G UpdateLimit=2 -G MarkerLimit=1
swap: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckOrder=0 -G CheckStorage=0 -G CheckProgress=0
progress: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckOrder=0 -G CheckSwap=0 -G CheckStorage=0
storage: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckOrder=0 -G CheckSwap=0 -G CheckProgress=0
cover: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckOrder=0 -G CheckSwap=0 -G CheckStorage=0 -G CheckProgress=0
cover_deep: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckOrder=0 -G CheckSwap=0 -G CheckStorage=0 -G CheckProgress=0 -G DeepCovers=1
order_pairs_deep: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckSwap=0 -G CheckStorage=0 -G CheckProgress=0 -G UpdateLimit=2 -G MarkerLimit=1
swap_deep: read_slang -D FORMAL -f rtl/tcms_formal.f formal/ICGx1_ASAP7_75t_R.sv formal/tcms_core_ref.sv formal/tcms_core_formal.sv --top tcms_core_formal -G CheckOrder=0 -G CheckStorage=0 -G CheckProgress=0
prep -top tcms_core_formal
# Out-of-range array selects leave x constants on mux inputs; take the other input so that they
# do not become free inputs in every step
opt_expr -mux_undef
opt_clean

[files]
rtl ../rtl
formal/ICGx1_ASAP7_75t_R.sv ICGx1_ASAP7_75t_R.sv
formal/tcms_core_ref.sv tcms_core_ref.sv
formal/tcms_core_formal.sv tcms_core_formal.sv

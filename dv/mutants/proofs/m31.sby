# Mutant m31 for every word, run from the repository folder

[tasks]
large
small

[options]
mode prove

[engines]
smtbmc yices

[script]
large: read_slang rtl/tcms_cfg_pkg_large.sv rtl/tcms_pkg.sv m31_miter.sv --top m31_miter
small: read_slang rtl/tcms_cfg_pkg_small.sv rtl/tcms_pkg.sv m31_miter.sv --top m31_miter
prep -top m31_miter

[files]
rtl rtl
m31_miter.sv dv/mutants/proofs/m31_miter.sv

`verilator_config

// The assertion macros read rst_ni in disable iff while the flops use it as
// an asynchronous reset. The assertion read builds no logic.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"

// Every build compiles its own file of package tcms_cfg_pkg, so these file
// names carry the build name as well.
lint_off -rule DECLFILENAME -file "*rtl/tcms_cfg_pkg_*.sv"

// The packages hold constants for every unit and build, and no one build
// uses all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/tcms_*pkg*.sv"

// The stateful stage follows the same two rules for its packages
lint_off -rule DECLFILENAME -file "*rtl/salu/tcms_salu_cfg_pkg_*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/salu/tcms_salu_*pkg*.sv"

// The LPM lookup follows the same two rules for its packages
lint_off -rule DECLFILENAME -file "*rtl/lpm/tcms_lpm_cfg_pkg_*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lpm/tcms_lpm_*pkg*.sv"

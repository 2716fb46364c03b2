# Synthesis of one build for ASAP7 at the slow corner
# Usage: gatesyn tools/synth.tcl BUILD OUTDIR

lassign $argv build outdir top
if {$top eq ""} {
  set top tcms_top
}
set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM

# Collect the build's sources from its file list
set sources [list]
set fh [open rtl/tcms_$build.f]
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "+*" $line]} {
    continue
  }
  lappend sources $line
}
close $fh

# Slow corner standard cells, then the register-file macro
set libs [list]
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend libs {*}[glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
lappend libs $libdir/fakeregfile_128x64.lib
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

set_thread_count 8
set_design_rules -same_polarity
read_rtl -top $top -include rtl -define SYNTHESIS=1 -ignore_assertions {*}$sources
link_design $top
read_sdc syn/constraints.sdc

synthesize -effort medium -goal speed

file mkdir $outdir
report_memories
stat
report_wns
report_tns
report_checks -path_count 400 -format end
report_checks -path_count 3
write_verilog $outdir/${top}_$build.v

# Fail on a missed or untimed setup check
set worst [worst_slack -max]
if {$worst < 0 || $worst >= 1e29} {
  puts "Setup check: worst slack $worst ps, FAILED"
  exit 1
}
puts "Setup check: worst slack $worst ps, met"

# Worst enables of the instantiated clock gates (clock-gating setup check)
puts "Clock gates: [llength [get_cells -hierarchical *u_icg]]"
report_checks -to [get_pins -hierarchical *u_icg/ENA] -path_count 5 -format end

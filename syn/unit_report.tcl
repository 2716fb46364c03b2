# Unit figures of the finished layout

set report_file [open $::env(REPORTS_DIR)/6_unit.rpt w]

# Count the signal nets and those with wires
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report_file "signal nets: $signal_nets"
puts $report_file "routed nets: $routed_nets"

# Give the die size
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
puts $report_file [format "die um: %.3f by %.3f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]

# Count cells and their area, leaving out fillers and taps
set cells 0
set macros 0
set clock_gates 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  if {[string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  if {[string match "ICG*" [$master getName]]} {
    incr clock_gates
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report_file "cells: $cells"
puts $report_file "macros: $macros"
puts $report_file "clock gates: $clock_gates"
puts $report_file [format "area um2: %.1f" $area]

# Report slack and power per corner, in ps and W
foreach corner $::env(CORNERS) {
  set setup_worst [worst_slack -max -corner $corner]
  set setup_total [total_negative_slack -max -corner $corner]
  set hold_worst [worst_slack -min -corner $corner]
  set hold_total [total_negative_slack -min -corner $corner]
  puts $report_file [format "corner %s setup worst %.1f total %.1f" $corner $setup_worst $setup_total]
  puts $report_file [format "corner %s hold worst %.1f total %.1f" $corner $hold_worst $hold_total]
}

# Time the tile write masks, whose nets each reach 128 tile pins
set tiles [get_cells -quiet -filter "ref_name == fakeregfile_128x64" *]
if {[llength $tiles] > 0} {
  set mask_pins [list]
  foreach pin [get_pins -of_objects $tiles] {
    if {[string match "wmask_in*" [get_property $pin lib_pin_name]]} {
      lappend mask_pins $pin
    }
  }
  # The report FIFO writes whole words, so its masks are tied and untimed
  foreach corner $::env(CORNERS) {
    set path [lindex [find_timing_paths -to $mask_pins -path_delay max -corner $corner] 0]
    if {$path eq ""} {
      puts $report_file "corner $corner write mask setup worst none"
    } else {
      puts $report_file [format "corner %s write mask setup worst %.1f" $corner [get_property $path slack]]
    }
  }
}
close $report_file

foreach corner $::env(CORNERS) {
  report_power -corner $corner > $::env(REPORTS_DIR)/6_power_$corner.rpt
}

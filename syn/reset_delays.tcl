# Reset port delays after placement

# Give the reset the data ports' delays once placement has buffered it. The
# shares of the period are those of constraints.sdc.
set io_clock [get_clocks clk_io]
set clock_period [get_property $io_clock period]
set reset_ports [get_ports -quiet rst_ni]
if {[llength $reset_ports] > 0} {
  set_input_delay -max [expr {0.2 * $clock_period}] -clock $io_clock $reset_ports
  set_input_delay -min [expr {0.02 * $clock_period}] -clock $io_clock $reset_ports
}

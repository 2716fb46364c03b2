# Titania-CMS timing constraints (times in ps)

set clock_period 2500
set io_max 500
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays are given against a virtual clock of the same period. It stands
# for the registers beyond the ports, which sit on the same clock tree, so the
# layout gives it the tree's latency instead of padding every input for hold.
create_clock -name clk_io -period $clock_period

# Data ports only: the reset is not buffered before placement. The epoch
# tick gets the same delays, though its false path below leaves them unused.
set data_inputs [list]
foreach port [get_ports *_i] {
  set name [get_name $port]
  if {$name ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set_input_delay -max $io_max -clock clk_io $data_inputs
set_input_delay -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# The epoch tick is asynchronous and enters through a two-flop synchronizer.
# A unit laid out alone has no such port.
set epoch_tick [get_ports -quiet epoch_tick_i]
if {[llength $epoch_tick] > 0} {
  set_false_path -from $epoch_tick
}

# Titania-CMS timing constraints (times in ps)

set clock_period 2500
set io_max 500
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]

# Data ports only: the reset is not buffered before placement
set data_inputs [list]
foreach port [get_ports *_i] {
  set name [get_name $port]
  if {$name ni {clk_i rst_ni epoch_tick_i}} {
    lappend data_inputs $port
  }
}
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The epoch tick is asynchronous and enters through a two-flop synchronizer
set_false_path -from [get_ports epoch_tick_i]

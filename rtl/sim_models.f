// Simulation models of the PDK macros
rtl/model/fakeregfile_128x64.sv
rtl/model/ICGx1_ASAP7_75t_R.sv

// Simulation models of the PDK macros
rtl/model/fakeregfile_128x64.sv

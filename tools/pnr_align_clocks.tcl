# Port clock alignment for the layout flow

# Give the virtual clock of the port delays the latency of the clock tree at
# every later step, so that ports are timed as if their neighbours sat on the
# same tree
align_virtual_clocks -follow

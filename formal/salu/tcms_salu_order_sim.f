// Order property of the stateful stage for simulation

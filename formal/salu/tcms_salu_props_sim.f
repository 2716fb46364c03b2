// Port, progress and ready properties of the stateful stage for simulation

# Port clock of the unit constraints
# Keep the virtual clock of the ports at the arrival of the clock tree at the registers
align_virtual_clocks -follow

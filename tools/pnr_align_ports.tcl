# Flow hook: the virtual clock of the port delays takes the arrival of the
# clock tree at the registers, at this step and every later one
align_virtual_clocks -follow

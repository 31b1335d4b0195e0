# The virtual clock of the port delays takes the arrival of the tree at the registers, from the
# tree on and in every later step and report
align_virtual_clocks -follow

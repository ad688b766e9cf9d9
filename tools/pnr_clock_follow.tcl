# PORT CLOCK
# The virtual clock of the port delays takes the tree's arrival at the registers as its
# latency, at every later step too, because the neighbours hang on the same tree
align_virtual_clocks -follow

# Layout hook: the virtual clock of the port delays follows the clock
# tree's arrival at the registers, from this step on
align_virtual_clocks -follow

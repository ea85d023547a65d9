# Floorplan hook: the virtual clock of the port delays follows the clock tree from here on
align_virtual_clocks -follow

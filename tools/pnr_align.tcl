# Port clock follows the clock tree; kept in the .odb for the later stages
align_virtual_clocks -follow

# Supply grid of a unit that holds laid-out blocks
# The blocks route up to M6 and keep their M6 straps as supply pins. The cell grid of the
# platform stops at their edges, and M7 straps run over the whole die and take the block pins
# with a via wherever they cross.

source [file join [file dirname [info script]] cell_grid.tcl]

# Cells and straps
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M7}
lm_cell_grid top
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.0}
add_pdn_connect -grid {top} -layers {M6 M7}

# RAM macros, as in the platform grid
define_pdn_grid -name {rams} -voltage_domains {CORE} -macro -default -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {rams} -layers {M4 M5}

# Blocks
define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $::env(LM_BLOCKS) \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {blocks} -layers {M6 M7}

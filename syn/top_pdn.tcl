# Supply grid of lm_top with its units as blocks

source [file join [file dirname [info script]] cell_grid.tcl]

# Cells in the channels, and the top straps over everything
# Every block obstructs M1 to M6, so the cell grid stops at its edges while M8 and M9 run across
# the whole die.
define_pdn_grid -name {top} -voltage_domains {CORE}
lm_cell_grid top
add_pdn_stripe -grid {top} -layer {M8} -width {0.48} -spacing {0.32} -pitch {21.6} -offset {2.0}
add_pdn_stripe -grid {top} -layer {M9} -width {0.48} -spacing {0.32} -pitch {21.6} -offset {2.0}
add_pdn_connect -grid {top} -layers {M5 M8}
add_pdn_connect -grid {top} -layers {M6 M9}
add_pdn_connect -grid {top} -layers {M8 M9}

# Blocks
# A block keeps its supply straps on M6 as pins, and M7 straps over it take them up to M8. A block
# that obstructed M7 would hide its pins from these vias and stay unpowered, so it stops the run.
set block_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    lappend block_masters [$master getName]
  }
}
set block_masters [lsort -unique $block_masters]
foreach master_name $block_masters {
  foreach box [[[ord::get_db] findMaster $master_name] getObstructions] {
    set layer [$box getTechLayer]
    if { $layer ne "NULL" && [$layer getName] eq "M7" } {
      error "top_pdn: $master_name obstructs M7, so the grid cannot reach its supply pins"
    }
  }
}

define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $block_masters \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_stripe -grid {blocks} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
  -offset {1.0}
add_pdn_connect -grid {blocks} -layers {M6 M7}
add_pdn_connect -grid {blocks} -layers {M7 M8}

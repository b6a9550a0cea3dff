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
# A unit keeps its supply straps on M6 as pins, and M7 straps over it take them up to M8. The
# array also routes on M7 and keeps its M7 straps as pins, which M8 takes directly. A block that
# obstructs M7 without supply pins there would stay unpowered, so it stops the run.
set units {}
set columns {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set on_m7 0
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if { $layer ne "NULL" && [$layer getName] eq "M7" } {
      set on_m7 1
    }
  }
  if { !$on_m7 } {
    lappend units [$master getName]
    continue
  }
  set supply_on_m7 0
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] ni {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if { $layer ne "NULL" && [$layer getName] eq "M7" } {
          set supply_on_m7 1
        }
      }
    }
  }
  if { !$supply_on_m7 } {
    error "top_pdn: [$master getName] obstructs M7 and has no supply pins there"
  }
  lappend columns [$master getName]
}
set units [lsort -unique $units]
set columns [lsort -unique $columns]

if { $units ne {} } {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $units \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_stripe -grid {blocks} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
    -offset {1.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
  add_pdn_connect -grid {blocks} -layers {M7 M8}
}
if { $columns ne {} } {
  define_pdn_grid -name {columns} -voltage_domains {CORE} -macro -cells $columns \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {columns} -layers {M7 M8}
}

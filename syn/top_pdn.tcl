# Supply grid of lm_top with its units as blocks

# Nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Cells in the channels, and the top straps over everything
# A block obstructs M1 to M6, or M1 to M7 if it also routes on M7, so the straps of M2 to M6
# stop at its edges while M8 and M9 run across the whole die.
define_pdn_grid -name {top} -voltage_domains {CORE}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.3}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M8} -width {0.48} -spacing {0.32} -pitch {21.6} -offset {2.0}
add_pdn_stripe -grid {top} -layer {M9} -width {0.48} -spacing {0.32} -pitch {21.6} -offset {2.0}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M5 M8}
add_pdn_connect -grid {top} -layers {M6 M9}
add_pdn_connect -grid {top} -layers {M8 M9}

# Blocks
# A block that routes up to M6 keeps its supply straps on M6 as pins, and M7 straps over it take
# them up to M8. A block that also routes on M7 has its M6 pins under an M7 obstruction, which
# the grid may not pass a via through, so it is left off the grid and named in the log.
set block_masters {}
set ram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  if { [string match "fake*" [$master getName]] } {
    lappend ram_masters [$master getName]
  } else {
    lappend block_masters [$master getName]
  }
}

set powered {}
foreach master [lsort -unique $block_masters] {
  set layers {}
  foreach box [[[ord::get_db] findMaster $master] getObstructions] {
    lappend layers [[$box getTechLayer] getName]
  }
  if { "M7" in $layers } {
    puts "top_pdn: $master obstructs M7 and is not connected to the grid"
  } else {
    lappend powered $master
  }
}

if { $powered ne {} } {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $powered \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_stripe -grid {blocks} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} \
    -offset {1.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
  add_pdn_connect -grid {blocks} -layers {M7 M8}
}

# RAM macros of a unit laid out in the top, as in the platform grid
if { $ram_masters ne {} } {
  define_pdn_grid -name {rams} -voltage_domains {CORE} -macro -cells [lsort -unique $ram_masters] \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {rams} -layers {M4 M5}
}

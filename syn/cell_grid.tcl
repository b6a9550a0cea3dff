# Supply nets and the platform's cell grid, for a parent that holds blocks

# Nets
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Rails and the M5 and M6 straps of the cells
# The straps stop at the edges of the blocks, which keep M1 to M6 for themselves.
proc lm_cell_grid { grid } {
  add_pdn_stripe -grid $grid -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid $grid -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid $grid -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} \
    -offset {0.300}
  add_pdn_stripe -grid $grid -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} \
    -offset {0.513}
  add_pdn_connect -grid $grid -layers {M1 M2}
  add_pdn_connect -grid $grid -layers {M2 M5}
  add_pdn_connect -grid $grid -layers {M5 M6}
}

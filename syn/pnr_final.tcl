# Corner summary for syn/pnr_report.py

set summary $::env(REPORTS_DIR)/6_lm_summary.rpt
set reset_port [get_ports i_rst_n]
set reset_sinks [all_registers -data_pins]
file delete -force $summary

proc lm_heading { file text } {
  set channel [open $file a]
  puts $channel "lm: $text"
  close $channel
}

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    lm_heading $summary "all paths $corner $delay"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 >> $summary
    lm_heading $summary "reset paths $corner $delay"
    report_checks -from $reset_port -to $reset_sinks -path_delay $delay -corner $corner >> $summary
  }
}

lm_heading $summary "area"
tee -file $summary -append -quiet {report_design_area}
lm_heading $summary "cells"
tee -file $summary -append -quiet {report_cell_usage}

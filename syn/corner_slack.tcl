# Setup and hold slack of each corner after routing

set corner_report [open $::env(REPORTS_DIR)/6_corner_slack.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set wns [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    puts $corner_report [format "%s %s wns %.1f tns %.1f" $corner $check $wns $tns]
  }
}
puts $corner_report "end"
close $corner_report

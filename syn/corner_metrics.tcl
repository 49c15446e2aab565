# ============================================================================
# corner_metrics.tcl : worst and total slack of each corner
# ============================================================================
# Run after the final report, with the extracted parasitics read. The flow
# records only the worst slack over all corners, so each corner is written
# to the metrics here as ..._corner:NAME. Slacks are given in ps.

foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    utl::metric_float "timing__${check}__ws__corner:$corner" $worst
    utl::metric_float "timing__${check}__tns__corner:$corner" $total
    puts [format "corner %s %s: worst slack %.1f ps, total negative slack %.1f ps" \
      $corner $check $worst $total]
  }
}

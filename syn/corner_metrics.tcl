# ============================================================================
# corner_metrics.tcl : worst and total slack of each corner
# ============================================================================
# Run after the final report, with the extracted parasitics read. The flow
# records only the worst slack over all corners, so each corner is written
# to the metrics here as ..._corner:NAME. Slacks are given in ps.
#
# The recovery and removal figures are the worst slacks of the timer's
# asynchronous path group, which holds the checks at the clear and preset
# pins of the flops. A corner with no such check gets no figure, and the
# summary reports it as missing unless the run has no such flop.

# The timer checks recovery and removal by default, and every step of the
# flow keeps that default. It is set again here so that the figures never
# rest on it. The SDC is no place for it, because the flow reads that file
# once and hands on only the constraints it writes back out, so the setting
# would never reach the repair steps.
set ::sta_recovery_removal_checks_enabled 1

# ----------------------------------------------------------------------------
# Setup and hold
# ----------------------------------------------------------------------------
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

# ----------------------------------------------------------------------------
# Recovery and removal
# ----------------------------------------------------------------------------
# Flops with a clear or preset pin, so that a run without any can be told
# from one whose checks are missing
set async_flops [llength [get_cells -quiet -hierarchical -filter "ref_name =~ DFFASR*"]]
utl::metric_int "design__async_flop__count" $async_flops
puts "asynchronously reset flops: $async_flops"

foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    # Worst path of every checked endpoint
    set ends [find_timing_paths -path_group asynchronous -corner $corner \
                -path_delay $min_max -group_path_count 1000000 \
                -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts "corner $corner $check: no check"
      continue
    }

    set end   [lindex $ends 0]
    set worst [expr {[$end slack] * 1e12}]
    utl::metric_float "timing__${check}__ws__corner:$corner" $worst
    puts [format "corner %s %s: worst slack %.1f ps at %s (%s), %d endpoints" \
      $corner $check $worst [get_full_name [[$end vertex] pin]] [$end check_role] \
      [llength $ends]]
  }
}

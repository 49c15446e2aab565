# ============================================================================
# corner_metrics.tcl : slacks, constraint gaps and routing of a run
# ============================================================================
# Run after the final report, with the extracted parasitics read. The flow
# records only the worst slack over all corners, so each corner is written
# to the metrics here as ..._corner:NAME. Slacks are given in ps.
#
# The recovery and removal figures are the worst slacks of the timer's
# asynchronous path group, which holds the checks at the clear and preset
# pins of the flops. A corner with no such check gets no figure, and the
# summary reports it as missing unless the run has no such flop.
#
# A figure that cannot be found is left out of the metrics rather than
# written as zero, so that the summary fails the run on it.

# The timer checks recovery and removal by default, and every step of the
# flow keeps that default. It is set again here so that the figures never
# rest on it. The SDC is no place for it, because the flow reads that file
# once and hands on only the constraints it writes back out, so the setting
# would never reach the repair steps.
set ::sta_recovery_removal_checks_enabled 1

# The timer gives a slack of 1e30 s where no path is checked
set no_path 1e29

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
# Periods are written in ps from the timer's own seconds, so an SDC read in
# another time unit than it was written for shows as another period
utl::metric_int "timing__clock__count" [llength [all_clocks]]
foreach clock [all_clocks] {
  set period [expr {[sta::time_ui_sta [get_property $clock period]] * 1e12}]
  utl::metric_float "timing__clock__period__clock:[get_name $clock]" $period
  puts [format "clock %s: period %.1f ps" [get_name $clock] $period]
}

# ----------------------------------------------------------------------------
# Constraint gaps
# ----------------------------------------------------------------------------
# Every check of check_setup: ports without a minimum or a maximum delay,
# unconstrained endpoints, unclocked registers, loops and the like. Each
# warning gives its count, and a line of any other form leaves the figure
# out.
set setup_report $::env(REPORTS_DIR)/6_check_setup.rpt
check_setup -verbose > $setup_report

set gaps 0
set unread {}
set channel [open $setup_report r]
foreach line [split [read $channel] "\n"] {
  if {[regexp {^Warning: There (?:is|are) ([0-9]+) (.*)\.$} $line -> count what]} {
    incr gaps $count
    puts "constraint gap: $count $what"
  } elseif {[string trim $line] ne "" && ![string match " *" $line]} {
    lappend unread $line
  }
}
close $channel
if {[llength $unread] == 0} {
  utl::metric_int "timing__constraint__gaps" $gaps
  puts "constraint gaps: $gaps ($setup_report)"
} else {
  puts "constraint gaps: unread lines in $setup_report: [lindex $unread 0]"
}

# ----------------------------------------------------------------------------
# Setup and hold
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  foreach {check min_max} {setup max hold min} {
    set worst_s [sta::worst_slack_scene $scene $min_max]
    if {abs($worst_s) >= $no_path} {
      puts "corner $corner $check: no path"
      continue
    }
    set worst [expr {$worst_s * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    utl::metric_float "timing__${check}__ws__corner:$corner" $worst
    utl::metric_float "timing__${check}__tns__corner:$corner" $total
    puts [format "corner %s %s: worst slack %.1f ps, total negative slack %.1f ps" \
      $corner $check $worst $total]
  }
}

# ----------------------------------------------------------------------------
# Checked pins
# ----------------------------------------------------------------------------
# The enables of the clock gates and the clear and preset pins of the flops
# must each carry their checks at every corner. A pin tied to a constant
# has none to carry.
proc bxb_tied {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {[llength $net] == 0} {
    return 0
  }
  foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
    if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      return 1
    }
  }
  return 0
}

proc bxb_live_pins {cells names} {
  set live {}
  foreach pin [get_pins -quiet -of_objects $cells -filter "direction == input"] {
    if {[get_property $pin name] in $names && ![bxb_tied $pin]} {
      lappend live $pin
    }
  }
  return $live
}

# Pins of the list without a path ending in the check
proc bxb_open_pins {pins corner min_max check} {
  if {[llength $pins] == 0} {
    return 0
  }
  set ends [find_timing_paths -to $pins -corner $corner -path_delay $min_max \
              -group_path_count 1000000 -endpoint_path_count 1]
  set checked [dict create]
  foreach end $ends {
    if {[string match "*$check*" [$end check_role]]} {
      dict set checked [get_full_name [[$end vertex] pin]] 1
    }
  }
  return [expr {[llength $pins] - [dict size $checked]}]
}

set gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
set enables [bxb_live_pins $gates {ENA SE}]
utl::metric_int "design__clock_gate__count" [llength $gates]
puts "clock gates: [llength $gates], [llength $enables] enable pins not tied"

set async_cells [get_cells -quiet -hierarchical -filter "ref_name =~ DFFASR*"]
set async_pins [bxb_live_pins $async_cells {SETN RESETN}]
utl::metric_int "design__async_flop__count" [llength $async_cells]
utl::metric_int "design__async_pin__count" [llength $async_pins]
puts "asynchronously reset flops: [llength $async_cells], [llength $async_pins] clear and preset pins not tied"

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set open [bxb_open_pins $enables $corner $min_max $check]
    utl::metric_int "timing__${check}__gate_open__corner:$corner" $open
    puts "corner $corner $check: $open clock gate enables without the check"
  }
  foreach {check min_max} {recovery max removal min} {
    set open [bxb_open_pins $async_pins $corner $min_max $check]
    utl::metric_int "timing__${check}__open__corner:$corner" $open
    puts "corner $corner $check: $open clear and preset pins without the check"
  }
}

# ----------------------------------------------------------------------------
# Recovery and removal
# ----------------------------------------------------------------------------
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

# ----------------------------------------------------------------------------
# Routing of the final layout
# ----------------------------------------------------------------------------
# Signal nets of two pins or more without any wire, then the router's own
# test that every pin is reached
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
utl::metric_int "route__net__unrouted" $unrouted
utl::metric_int "route__design__unrouted" [expr {![design_is_routed -verbose]}]
puts "nets without wire: $unrouted"

# The router's rule check again on the layout that is handed on, after the
# fill cells
set drc_report $::env(REPORTS_DIR)/6_final_drc.rpt
drt::check_drc -output_file $drc_report
set channel [open $drc_report r]
set violations [regexp -all -line {^violation type:} [read $channel]]
close $channel
utl::metric_int "route__drc_errors" $violations
puts "router rule violations on the final layout: $violations ($drc_report)"

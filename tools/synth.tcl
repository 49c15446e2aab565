# ============================================================================
# synth.tcl : synthesis of one top at the ASAP7 slow corner
# ============================================================================
# Words: top, file list, SDC, output folder, then the Liberty files with the
# macros last, because the first file sets the time unit. SYN_KEEP names the
# modules that stay apart for the per-unit report, SYN_KEEP_PORTS those of
# them that keep the ports of the RTL, SYN_BLACKBOX the modules that are left
# as empty instances, SYN_BOX_MODELS the Liberty files that time them (each
# box needs a cell unless SYN_BOX_UNTIMED is set), SYN_PARAMS the parameters
# of the top as NAME=VALUE words, SYN_THREADS the threads.

lassign $argv top file_list sdc_file out_dir
set lib_files [lrange $argv 4 end]

# File list
proc read_file_list {path} {
  set sources {}
  set includes {}
  set defines {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match {+incdir+*} $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend includes $dir }
        }
      } elseif {[string match {+define+*} $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {$word eq "-f"} {
        error "nested file lists are not supported in $path"
      } else {
        lappend sources $word
      }
    }
  }
  close $channel
  return [list $sources $includes $defines]
}

lassign [read_file_list $file_list] sources includes defines

set keep_modules {}
if {[info exists ::env(SYN_KEEP)]} {
  set keep_modules $::env(SYN_KEEP)
}
set keep_ports {}
if {[info exists ::env(SYN_KEEP_PORTS)]} {
  set keep_ports $::env(SYN_KEEP_PORTS)
}
set blackboxes {}
if {[info exists ::env(SYN_BLACKBOX)]} {
  set blackboxes $::env(SYN_BLACKBOX)
}
set params {}
if {[info exists ::env(SYN_PARAMS)]} {
  set params $::env(SYN_PARAMS)
}
set box_models {}
if {[info exists ::env(SYN_BOX_MODELS)]} {
  set box_models $::env(SYN_BOX_MODELS)
}
set box_untimed [expr {[info exists ::env(SYN_BOX_UNTIMED)] && $::env(SYN_BOX_UNTIMED) ne ""}]
set threads 2
if {[info exists ::env(SYN_THREADS)] && $::env(SYN_THREADS) ne ""} {
  set threads $::env(SYN_THREADS)
}
set_thread_count $threads

# Libraries and design
foreach lib $lib_files {
  read_liberty $lib
}

# Black box models. A box without a cell is timed by guesses that differ
# from the budgets of its own run, so such a run stops here.
foreach lib $box_models {
  read_liberty $lib
}
if {!$box_untimed} {
  foreach module $blackboxes {
    if {[llength [get_lib_cells -quiet $module]] == 0} {
      error "black box $module has no timing model (SYN_BOX_MODELS: $box_models)"
    }
  }
}

set read_args [list -top $top -define BXB_ASAP7_MACROS=1]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define $defines {
  lappend read_args -define $define
}
foreach module $blackboxes {
  lappend read_args -blackbox $module
}
foreach param $params {
  lappend read_args -parameter $param
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
set_design_rules -same_polarity

# Modules kept by name may lose unread ports and take in constants, so only
# the whole netlist can be proved against the RTL. With their ports kept
# nothing crosses their borders, and each one can be proved alone.
set keep_plain {}
foreach module $keep_modules {
  if {[lsearch -exact $keep_ports $module] < 0} {
    lappend keep_plain $module
  }
}
if {[llength $keep_plain] > 0} {
  set_keep_hierarchy {*}$keep_plain
}
if {[llength $keep_ports] > 0} {
  set_keep_hierarchy -ports {*}$keep_ports
}

read_rtl {*}$read_args $sources
link_design $top
read_sdc $sdc_file

# Build and report. The netlist slack, with ideal clocks and wire loads by
# fan-out, lies 250 to 420 ps below the layout estimate on wide datapaths,
# and synthesis stops improving a path once the estimate meets the period.
# Aim at 0.85 of the period so the netlist meets it too.
# SYN_AIM sets another aim.
set aim 0.85
if {[info exists ::env(SYN_AIM)] && $::env(SYN_AIM) ne ""} {
  set aim $::env(SYN_AIM)
}
set_layout_estimate -figures [list aim $aim]
synthesize -stages $out_dir/stages
report_results > $out_dir/results.rpt
report_checks -path_count 20 > $out_dir/timing.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# Paths into and out of the black boxes
if {[llength $blackboxes] > 0} {
  set box_report $out_dir/boxes.rpt
  close [open $box_report w]
  foreach module $blackboxes {
    set cells [get_cells -hierarchical -quiet -filter "ref_name == $module"]
    set channel [open $box_report a]
    puts $channel "=== $module: [llength $cells] instances, paths to its inputs, then from its outputs"
    close $channel
    if {[llength $cells] > 0} {
      set inputs [get_pins -quiet -of_objects $cells -filter "direction == input"]
      set outputs [get_pins -quiet -of_objects $cells -filter "direction == output"]
      report_checks -to $inputs -path_count 5 >> $box_report
      report_checks -through $outputs -path_count 5 >> $box_report
    }
  }
}

write_netlist $out_dir/$top.v

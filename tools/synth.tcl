# ============================================================================
# synth.tcl : synthesis of one top at the ASAP7 slow corner
# ============================================================================
# Words: top, file list, SDC, output folder, then the Liberty files with the
# macros last, because the first file sets the time unit.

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

# Libraries and design
foreach lib $lib_files {
  read_liberty $lib
}

set read_args [list -top $top -define BXB_ASAP7_MACROS=1]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define $defines {
  lappend read_args -define $define
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity

read_rtl {*}$read_args $sources
link_design $top
read_sdc $sdc_file

# Build and report
synthesize -stages $out_dir/stages
report_results > $out_dir/results.rpt
report_checks -path_count 10 > $out_dir/timing.rpt
report_cell_usage > $out_dir/cells.rpt
write_netlist $out_dir/$top.v

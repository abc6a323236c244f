# gatesyn script: one build at one corner, with the named modules kept for the area report.
# Words: top=NAME files=LIST sdc=FILE out=DIR threads=N libs={..} dont_use={..} keep={..} [stages=DIR]

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: word '$word' is not key=value"
  }
  set option($key) $value
}
foreach key {top files sdc out threads libs dont_use keep} {
  if {![info exists option($key)]} {
    error "synth.tcl: $key= is missing"
  }
}

# File lists: +incdir+, -f and -F as the simulator reads them
proc read_file_list {list_file relative_to_list} {
  set base [expr {$relative_to_list ? [file dirname $list_file] : [pwd]}]
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
      foreach part [split [string trimright $dir +] +] {
        read_rtl -include [file normalize [file join $base $part]]
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      read_file_list [file normalize [file join $base $nested]] 1
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list [file normalize [file join $base $nested]] 0
    } else {
      read_rtl [file normalize [file join $base $line]]
    }
  }
}

# Libraries
read_liberty {*}$option(libs)
set_dont_use $option(dont_use)
set_thread_count $option(threads)

# Design
set_design_rules -same_polarity
read_file_list [file normalize $option(files)] 1
read_rtl -top $option(top)
foreach module $option(keep) {
  set_keep_hierarchy $module
}
read_sdc $option(sdc)

# The design after the word-level steps names every product that synthesis builds. The stages folder
# guides the equivalence checker and leaves the netlist as it is.
set out $option(out)
file mkdir $out
if {[info exists option(stages)] && $option(stages) ne ""} {
  synthesize -dump wopt=$out/words.v -stages $option(stages)
} else {
  synthesize -dump wopt=$out/words.v
}

# Reports, one file each, for the report script
report_results > $out/results.rpt
report_worst_slack -digits 1 > $out/worst_slack.rpt
report_tns -digits 1 > $out/tns.rpt
report_design_area > $out/design_area.rpt
report_cell_usage > $out/cell_usage.rpt
# Every endpoint, so that the report can give each unit's worst slack
report_checks -path_count 1000000 -format end -digits 1 > $out/endpoints.rpt
report_checks -path_count 3 -digits 1 > $out/paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_check_types > $out/check_types.rpt
report_self_check > $out/self_check.rpt
write_netlist $out/$option(top).v

# Figures for the layout check, written after the final extraction

set block [ord::get_db_block]
set lines [list "design [$block getName]"]

# Logic cells, without taps, fillers and decaps
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die [$block getDieArea]
lappend lines "cells $cells"
lappend lines [format "cell_area_um2 %.1f" $cell_area]
lappend lines [format "core_area_um2 %.1f" $core_area]
lappend lines [format "die_um %.2f %.2f" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
lappend lines [format "utilization %.4f" [expr {$cell_area / $core_area}]]

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend lines "signal_nets $nets"
lappend lines "unrouted_nets $unrouted"

# Worst slack per corner, over the clock's group and the reset's recovery and removal checks
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    sta::redirect_string_begin
    report_checks -path_delay $min_max -corner $corner -format slack_only -digits 1
    set text [sta::redirect_string_end]
    set worst ""
    foreach {- group slack} [regexp -all -inline -line {^(\S+)\s+(-?[0-9.]+)$} $text] {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      error "final_checks.tcl: no $check slack at $corner in '$text'"
    }
    lappend lines "${check}_slack_ps $corner $worst"
  }
}

# Assertion of the reset to the ports, which the figures above include. Every output that the clears behind
# the gates can change, found through the flip-flops' clear arcs, must also have a timed path from rst_ni, so
# that an output left ungated is caught. The arcs are left out of every other figure, because with them the
# synchronizer's clock edge also starts paths through the clears that cannot occur.
proc reset_ports {} {
  set ports [dict create]
  foreach path_end [find_timing_paths -from [get_ports rst_ni] -to [all_outputs] -path_delay min_max \
      -group_path_count 100000 -endpoint_path_count 1] {
    dict set ports [get_full_name [$path_end pin]] 1
  }
  return [lsort [dict keys $ports]]
}
set gated [reset_ports]
set ::sta_preset_clear_arcs_enabled 1
set cleared [reset_ports]
set ::sta_preset_clear_arcs_enabled 0
set ungated {}
foreach port $cleared {
  if {$port ni $gated} {
    lappend ungated $port
  }
}
lappend lines "reset_gated_ports [llength $gated]"
lappend lines "reset_ungated_ports [llength $ungated] [join $ungated { }]"

set reset_paths $::env(REPORTS_DIR)/6_layout_reset.rpt
close [open $reset_paths w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    sta::redirect_string_begin
    report_checks -from [get_ports rst_ni] -to [all_outputs] -path_delay $min_max -corner $corner \
      -format slack_only -digits 1
    set text [sta::redirect_string_end]
    set worst ""
    foreach {- group slack} [regexp -all -inline -line {^(\S+)\s+(-?[0-9.]+)$} $text] {
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    if {$worst eq ""} {
      error "final_checks.tcl: no $check slack from rst_ni to the outputs at $corner in '$text'"
    }
    lappend lines "reset_${check}_slack_ps $corner $worst"
    set channel [open $reset_paths a]
    puts $channel "# $corner $check"
    close $channel
    report_checks -from [get_ports rst_ni] -to [all_outputs] -path_delay $min_max -corner $corner \
      -group_path_count 3 -endpoint_path_count 1 -fields {slew cap fanout} -digits 1 >> $reset_paths
  }
}

set channel [open $::env(REPORTS_DIR)/6_layout_check.rpt w]
puts $channel [join $lines "\n"]
close $channel

# Worst paths per corner, for the designers
set channel [open $::env(REPORTS_DIR)/6_layout_paths.rpt w]
close $channel
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set channel [open $::env(REPORTS_DIR)/6_layout_paths.rpt a]
    puts $channel "# $corner $check"
    close $channel
    report_checks -path_delay $min_max -corner $corner -group_path_count 20 -endpoint_path_count 1 \
      -format end >> $::env(REPORTS_DIR)/6_layout_paths.rpt
    report_checks -path_delay $min_max -corner $corner -group_path_count 5 -endpoint_path_count 1 \
      -fields {slew cap fanout} -digits 1 >> $::env(REPORTS_DIR)/6_layout_paths.rpt
  }
}

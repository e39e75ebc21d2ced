# Routed-design figures at every corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
set report [open $::env(REPORTS_DIR)/7_checks.rpt w]

# Count signal nets without wiring
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $signal_nets unrouted $unrouted"

# Count standard cells and their area, fill and tap cells left out
set cells 0
set area 0.0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER ENDCAP}} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * \
    [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report [format "cells %d macros %d area %.1f" $cells $macros $area]

# Report the worst slack of each corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $report [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Report the worst slack of each clock at each corner
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    set figures {}
    foreach delay {max min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner -path_group $name \
        -group_path_count 1]
      if {[llength $paths]} {
        lappend figures [format %.1f [get_property [lindex $paths 0] slack]]
      } else {
        lappend figures none
      }
    }
    puts $report [format "clock %s corner %s setup %s hold %s" $name $corner {*}$figures]
  }
}

# Report the worst path of each handshake payload bound at each corner
# Ask only for groups that exist, because OpenSTA warns of an unknown group and reports all paths.
set payload_groups {}
foreach group {tap_request tap_result} {
  if {[lsearch -exact [sta::path_group_names] $group] >= 0} {
    lappend payload_groups $group
  }
}
foreach corner $::env(CORNERS) {
  foreach group $payload_groups {
    set paths [find_timing_paths -path_delay max -corner $corner -path_group $group \
      -group_path_count 1]
    if {[llength $paths]} {
      set path [lindex $paths 0]
      set arrival [get_property [lindex [get_property $path points] end] arrival]
      set slack [get_property $path slack]
      puts $report [format "group %s corner %s setup %.1f arrival %.1f required %.1f" $group \
        $corner $slack $arrival [expr {$arrival + $slack}]]
    } else {
      puts $report "group $group corner $corner setup none"
    }
  }
}
close $report

# Keep the worst paths in the log
report_checks -path_delay max -group_path_count 5 -format summary
report_checks -path_delay min -group_path_count 5 -format summary
foreach corner $::env(CORNERS) {
  foreach group $payload_groups {
    report_checks -path_delay max -corner $corner -path_group $group
  }
}
exit 0

# Slow-corner timing of the synthesized netlist

# Read the design
puts "sta: reading libraries and netlist"
foreach lib $::env(RL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RL_NETLIST)
link_design $::env(RL_TOP)
read_sdc $::env(RL_SDC)

# Time data pins only. The reset nets reach every flop without a buffer tree until
# placement, so their paths and the recovery and removal checks are left to the layout.
# Every reset path starts at the reset synchronizer or passes the soft-reset net.
set sta_recovery_removal_checks_enabled 0
set reset_cells [get_cells -hierarchical -quiet {*u_reset_sync.stage*}]
set reset_nets [get_nets -hierarchical -quiet {*soft_reset unit_rst_n}]
if {[llength $reset_cells] == 0 || [llength $reset_nets] == 0} {
  puts "sta: ERROR reset synchronizer or reset nets not found in the netlist"
  exit 1
}
set_false_path -from $reset_cells
set_false_path -through $reset_nets

# Report size
set cell_count [llength [get_cells -hierarchical -quiet -filter "is_hierarchical == 0" *]]
set flop_count [llength [all_registers -edge_triggered]]
puts "sta: cells $cell_count"
puts "sta: flops $flop_count"

# Report setup timing
puts "sta: worst paths"
report_checks -path_delay max -group_path_count 10 -format summary
puts ""
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1

# Report the handshake payload bounds
# A build with TAP flops must have both groups, or the SDC found no payload to bound.
set tap_clocks [get_clocks -quiet tck]
if {[llength $tap_clocks] && [llength [all_registers -clock $tap_clocks]]} {
  foreach group {tap_request tap_result} {
    set paths {}
    if {[lsearch -exact [sta::path_group_names] $group] >= 0} {
      set paths [find_timing_paths -path_delay max -path_group $group -group_path_count 1]
    }
    if {[llength $paths] == 0} {
      puts "sta: ERROR no $group path, the SDC found no handshake payload"
      exit 1
    }
    set path [lindex $paths 0]
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    set slack [get_property $path slack]
    report_checks -path_delay max -path_group $group -fields {fanout} -digits 1
    puts [format "sta: group %s worst setup slack %.1f ps (arrival %.1f ps, required %.1f ps)" \
      $group $slack $arrival [expr {$arrival + $slack}]]
  }
}
set worst [sta::worst_slack -max]
puts "sta: worst setup slack [format %.1f $worst] ps"
report_tns -digits 1
exit 0

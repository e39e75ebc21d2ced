# Slow-corner timing of the synthesized logic BIST netlist

# Read the design
puts "sta: reading libraries and netlist"
foreach lib $::env(RL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(RL_NETLIST)
link_design $::env(RL_TOP)
read_sdc $::env(RL_SDC)

# Time data pins only. The reset nets reach every flop without a buffer tree until
# placement, so paths from the reset ports and the reset synchronizers are left to the layout.
set sta_recovery_removal_checks_enabled 0
set reset_ports [get_ports -quiet {rst_n tdr_rst_n}]
set reset_cells [get_cells -hierarchical -quiet {*reset_sync*stage*}]
puts "sta: [llength $reset_ports] reset ports and [llength $reset_cells] reset synchronizer flops left to the layout"
if {[llength $reset_ports] == 0} {
  puts "sta: ERROR reset ports not found"
  exit 1
}
set_false_path -from $reset_ports
if {[llength $reset_cells]} {
  set_false_path -from $reset_cells
}

# Report size
set cell_count [llength [get_cells -hierarchical -quiet -filter "is_hierarchical == 0" *]]
set flop_count [llength [all_registers -edge_triggered]]
puts "sta: cells $cell_count"
puts "sta: flops $flop_count"

# Report setup timing per clock and overall
puts "sta: worst paths"
report_checks -path_delay max -group_path_count 10 -format summary
puts ""
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {fanout} -digits 1
foreach clock [get_clocks *] {
  set name [get_name $clock]
  set paths [find_timing_paths -path_delay max -to $clock -group_path_count 1]
  if {[llength $paths]} {
    puts "sta: clock $name worst setup slack [format %.1f [get_property [lindex $paths 0] slack]] ps"
  } else {
    puts "sta: clock $name no constrained path"
  }
}
set worst [sta::worst_slack -max]
puts "sta: worst setup slack [format %.1f $worst] ps"
report_tns -digits 1
exit 0

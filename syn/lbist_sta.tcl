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

# Take the worst over the path groups, because a payload bound has a group of its own.
foreach clock [get_clocks *] {
  set name [get_name $clock]
  set worst {}
  foreach path [find_timing_paths -path_delay max -to $clock -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst ne ""} {
    puts "sta: clock $name worst setup slack [format %.1f $worst] ps"
  } else {
    puts "sta: clock $name no constrained path"
  }
}

# Report the tester-mode paths of the core-facing scan ports
# The codec flops and these ports carry both clocks, so keep the paths that scan_clock both
# launches and takes. Each is one of the compression or bypass paths that scan_clk times.
proc report_tester_path {name from to} {
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts "sta: ERROR $name, port or flop not found"
    exit 1
  }
  set worst {}
  foreach path [find_timing_paths -path_delay max -from $from -to $to -group_path_count 10000 \
    -endpoint_path_count 2] {
    set launch [get_property $path startpoint_clock]
    set capture [get_property $path endpoint_clock]
    if {$launch eq "" || $capture eq ""} {
      continue
    }
    if {[get_name $launch] ne "scan_clock" || [get_name $capture] ne "scan_clock"} {
      continue
    }
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < [lindex $worst 0]} {
      set worst [list $slack [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
  if {$worst eq ""} {
    puts "sta: tester $name no scan_clock path"
    return
  }
  lassign $worst slack start end
  report_checks -path_delay max -from $start -to $end -fields {fanout} -digits 1
  puts [format "sta: tester %s worst setup slack %.1f ps (%s to %s)" $name $slack $start $end]
}
set chain_si [get_ports -quiet {chain_si[*]}]
set chain_so [get_ports -quiet {chain_so[*]}]
set codec_clock_pins [all_registers -clock [get_clocks scan_clock] -clock_pins]
set codec_data_pins [all_registers -clock [get_clocks scan_clock] -data_pins]
report_tester_path "scan_in to chain_si" [get_ports -quiet {scan_in[*]}] $chain_si
report_tester_path "chain_so to chain_si" $chain_so $chain_si
report_tester_path "codec to chain_si" $codec_clock_pins $chain_si
report_tester_path "chain_so to codec" $chain_so $codec_data_pins
report_tester_path "scan_en to cut_scan_enable" [get_ports -quiet scan_en] \
  [get_ports -quiet cut_scan_enable]
report_tester_path "codec to test_mode" $codec_clock_pins [get_ports -quiet test_mode]

# Report the TDR handshake payload bounds
# A build with TDR flops must have both groups, or the SDC found no payload to bound.
set tap_clocks [get_clocks -quiet tck]
if {[llength $tap_clocks] && [llength [all_registers -clock $tap_clocks]]} {
  foreach group {tdr_request tdr_result} {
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

# Fail on a negative slack
set worst [sta::worst_slack -max]
puts "sta: worst setup slack [format %.1f $worst] ps"
report_tns -digits 1
if {$worst < 0} {
  puts "sta: FAILED, negative setup slack"
  exit 1
}
exit 0

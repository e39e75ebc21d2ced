# Reedling-LBIST timing constraints

# Clocks
set clk_period 2350
set dom_period 2350
set tck_period 10000
set scan_period 10000

create_clock -name core_clock -period $clk_period [get_ports clk]
create_clock -name scan_clock -period $scan_period [get_ports scan_clk]
set has_tck [expr {[llength [get_ports -quiet tck]] > 0}]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]
  set groups [list -group [get_clocks {core_clock tck}]]
} else {
  set groups [list -group [get_clocks core_clock]]
}
lappend groups -group [get_clocks scan_clock]
set domain_clocks {}
foreach port [get_ports -quiet {dom_clk[*]}] {
  set index [regsub {^.*\[([0-9]+)\]$} [get_name $port] {\1}]
  set name dom_clock_$index
  create_clock -name $name -period $dom_period $port
  lappend domain_clocks $name
  lappend groups -group [get_clocks $name]
}

# The core clock, the tester clock, TCK and every domain clock have no phase relation. Every
# control level crosses through a two-flop synchronizer, the TDR payload through a four-phase
# handshake whose payload is bounded below, and the codec clock mux switches only while the
# codec is idle. TCK shares a group with the core clock only because OpenSTA drops every path
# between asynchronous groups, max-delay paths included, so the TDR crossings are cut one by
# one below.
set_clock_groups -asynchronous {*}$groups

# TDR handshake crossings
# A crossing left out here is timed as a synchronous path and fails.
if {$has_tck} {
  set core_clocks [get_clocks core_clock]
  set tap_clocks [get_clocks tck]

  # Cut the request, acknowledge and core reset at their synchronizers
  set core_synchronizers [get_cells -hierarchical -quiet {*u_tdr.u_request_sync.stage*}]
  set tap_synchronizers [get_cells -hierarchical -quiet \
    {*u_tdr.u_acknowledge_sync.stage* *u_tdr.u_core_reset_sync.stage*}]
  if {[llength $core_synchronizers]} {
    set_false_path -from $tap_clocks -to $core_synchronizers
  }
  if {[llength $tap_synchronizers]} {
    set_false_path -from $core_clocks -to $tap_synchronizers
  }

  # Bound the payload of the handshake
  # The core side takes the address, data and write bit into pending_addr, pending_wdata and
  # pending_write two core cycles after the edge at which the request can first reach the
  # first synchronizer flop, and the TCK side takes the result into read_data two TCK cycles
  # after the acknowledge can. Each bus is bounded to one period of the clock that takes it
  # (2,350 ps and 10,000 ps), half of that time, so that it settles before it is taken
  # whatever the skew between the two clock trees. Hold is not checked, because a bus holds
  # still while its request or acknowledge is high.
  set request_payload [get_cells -hierarchical -quiet \
    {*u_tdr.request_write* *u_tdr.request_addr* *u_tdr.request_wdata*}]
  set result_payload [get_cells -hierarchical -quiet {*u_tdr.result_data* *u_tdr.result_error*}]
  if {[llength $request_payload]} {
    group_path -name tdr_request -from $request_payload -to $core_clocks
    set_max_delay $clk_period -ignore_clock_latency -from $request_payload -to $core_clocks
    set_false_path -hold -from $request_payload -to $core_clocks
  }
  if {[llength $result_payload]} {
    group_path -name tdr_result -from $result_payload -to $tap_clocks
    set_max_delay $tck_period -ignore_clock_latency -from $result_payload -to $tap_clocks
    set_false_path -hold -from $result_payload -to $tap_clocks
  }
}

# Port budgets
set core_input_max [expr {$clk_period * 0.2}]
set core_input_min 50
set core_output_max [expr {$clk_period * 0.2}]
set core_output_min -50
set tester_input_max [expr {$scan_period * 0.2}]
set tester_input_min 100
set tester_output_max [expr {$scan_period * 0.2}]
set tester_output_min -100

# Tester and TDR ports by name
set tester_names {scan_en scan_in scan_out}
set tck_names {tdr_rst_n tdr_select tdr_capture tdr_shift tdr_update tdr_tdi tdr_tdo}
set clock_names {clk scan_clk tck dom_clk cut_clk}
set codec_names {chain_si chain_so cut_scan_enable test_mode}
proc port_base {port} {
  return [regsub {\[[0-9]+\]$} [get_name $port] {}]
}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set base [port_base $port]
  if {[lsearch -exact $clock_names $base] >= 0} {
    continue
  }
  set is_input [expr {[get_property $port direction] == "input"}]
  if {[lsearch -exact $tester_names $base] >= 0} {
    set clock scan_clock
    set max [expr {$is_input ? $tester_input_max : $tester_output_max}]
    set min [expr {$is_input ? $tester_input_min : $tester_output_min}]
  } elseif {[lsearch -exact $tck_names $base] >= 0} {
    if {!$has_tck} {
      continue
    }
    set clock tck
    set max [expr {$tck_period * 0.2}]
    set min [expr {$is_input ? 100 : -100}]
  } else {
    set clock core_clock
    set max [expr {$is_input ? $core_input_max : $core_output_max}]
    set min [expr {$is_input ? $core_input_min : $core_output_min}]
  }
  if {$is_input} {
    set_input_delay -clock $clock -max $max $port
    set_input_delay -clock $clock -min $min $port
  } else {
    set_output_delay -clock $clock -max $max $port
    set_output_delay -clock $clock -min $min $port
  }

  # Time the core-facing scan ports against scan_clock as well
  # In compression and bypass the codec clock and the core scan enable come from scan_clk,
  # so these ports carry tester budgets on scan_clock beside their core_clock ones. The clock
  # groups keep the two apart, so each path is timed against the clock that launched it.
  if {[lsearch -exact $codec_names $base] >= 0} {
    set max [expr {$is_input ? $tester_input_max : $tester_output_max}]
    set min [expr {$is_input ? $tester_input_min : $tester_output_min}]
    if {$is_input} {
      set_input_delay -clock scan_clock -max $max -add_delay $port
      set_input_delay -clock scan_clock -min $min -add_delay $port
    } else {
      set_output_delay -clock scan_clock -max $max -add_delay $port
      set_output_delay -clock scan_clock -min $min -add_delay $port
    }
  }
}

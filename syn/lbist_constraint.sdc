# Reedling-LBIST timing constraints

# Clocks
set clk_period 2350
set dom_period 2350
set tck_period 10000
set scan_period 10000

create_clock -name core_clock -period $clk_period [get_ports clk]
create_clock -name scan_clock -period $scan_period [get_ports scan_clk]
set groups [list -group [get_clocks core_clock] -group [get_clocks scan_clock]]
set has_tck [expr {[llength [get_ports -quiet tck]] > 0}]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]
  lappend groups -group [get_clocks tck]
}
set domain_clocks {}
foreach port [get_ports -quiet {dom_clk[*]}] {
  set index [regsub {^.*\[([0-9]+)\]$} [get_name $port] {\1}]
  set name dom_clock_$index
  create_clock -name $name -period $dom_period $port
  lappend domain_clocks $name
  lappend groups -group [get_clocks $name]
}

# The core clock, the tester clock, TCK and every domain clock have no phase relation. Every
# control crossing goes through a two-flop synchronizer or a four-phase handshake, and the
# codec clock mux switches only while the codec is idle.
set_clock_groups -asynchronous {*}$groups

# Port budgets
set core_input_max [expr {$clk_period * 0.2}]
set core_input_min 50
set core_output_max [expr {$clk_period * 0.2}]
set core_output_min -50
set tester_input_max [expr {$scan_period * 0.2}]
set tester_input_min 100
set tester_output_max [expr {$scan_period * 0.2}]
set tester_output_min -100

# Tester and TDR ports by name; chain ports are timed against the codec clock sources
set tester_names {scan_en scan_in scan_out}
set tck_names {tdr_rst_n tdr_select tdr_capture tdr_shift tdr_update tdr_tdi tdr_tdo}
set clock_names {clk scan_clk tck dom_clk cut_clk}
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
}

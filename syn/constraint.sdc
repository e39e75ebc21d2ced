# Reedling-MBIST timing constraints

# Clocks
set clk_period 2350
set tck_period 10000

create_clock -name core_clock -period $clk_period [get_ports clk]
set has_tck [expr {[llength [get_ports -quiet tck]] > 0}]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]
}

# TAP handshake crossings
# TCK and the core clock have no phase relation. OpenSTA drops every path between clocks of
# an asynchronous clock group, max-delay paths included, so the crossings are cut one by one
# instead, and a crossing left out is timed as a synchronous path and fails.
if {$has_tck} {
  set core_clocks [get_clocks core_clock]
  set tap_clocks [get_clocks tck]

  # Cut the request, acknowledge, ready and reset-notice levels at their synchronizers
  set core_synchronizers [get_cells -hierarchical -quiet {*u_tap.u_cdc.u_*_sync.stage*}]
  set tap_synchronizers [get_cells -hierarchical -quiet {*u_tap.u_dr.u_*_sync.stage*}]
  if {[llength $core_synchronizers]} {
    set_false_path -from $tap_clocks -to $core_synchronizers
  }
  if {[llength $tap_synchronizers]} {
    set_false_path -from $core_clocks -to $tap_synchronizers
  }

  # Bound the payload of the handshake
  # The register file takes the address, data and write bit two core cycles after the edge
  # at which the request can first reach the first synchronizer flop, and the TAP takes the
  # result two TCK cycles after the acknowledge can. Each bus is bounded to one period of
  # the clock that takes it (2,350 ps and 10,000 ps), half of that time, so that it settles
  # before it is taken whatever the skew between the two clock trees. Hold is not checked,
  # because a bus holds still while its request or acknowledge is high.
  set request_payload [get_cells -hierarchical -quiet \
    {*u_tap.u_dr.request_write* *u_tap.u_dr.request_addr* *u_tap.u_dr.request_wdata*}]
  set result_payload [get_cells -hierarchical -quiet \
    {*u_tap.u_cdc.result_data* *u_tap.u_cdc.result_error*}]
  if {[llength $request_payload]} {
    group_path -name tap_request -from $request_payload -to $core_clocks
    set_max_delay $clk_period -ignore_clock_latency -from $request_payload -to $core_clocks
    set_false_path -hold -from $request_payload -to $core_clocks
  }
  if {[llength $result_payload]} {
    group_path -name tap_result -from $result_payload -to $tap_clocks
    set_max_delay $tck_period -ignore_clock_latency -from $result_payload -to $tap_clocks
    set_false_path -hold -from $result_payload -to $tap_clocks
  }
}

# Port budgets
set core_input_max [expr {$clk_period * 0.2}]
set core_input_min 50
set core_output_max [expr {$clk_period * 0.2}]
set core_output_min -50
set tap_input_max [expr {$tck_period * 0.2}]
set tap_input_min 100
set tap_output_max [expr {$tck_period * 0.2}]
set tap_output_min -100

# Split ports by clock
# A layout part names the pins of a removed unit as instance.pin, so match the last name only.
set tap_names {tms tdi trst_n tdo tdo_en}
proc tap_port {port} {
  global has_tck tap_names
  set name [regsub {^.*\.} [get_name $port] {}]
  regsub {\[[0-9]+\]$} $name {} name
  return [expr {$has_tck && [lsearch -exact $tap_names $name] >= 0}]
}
set core_inputs {}
set tap_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[tap_port $port]} {
    lappend tap_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs {}
set tap_outputs {}
foreach port [all_outputs] {
  if {[tap_port $port]} {
    lappend tap_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Reference pins for the port budgets
# A port budget counts from a flop clock pin inside the block, so after clock tree synthesis
# the launch or capture outside sits behind the same tree as the flops here, at every corner.
# Before the tree exists the pin is an ideal clock sink and the budgets count from zero.
# Skip the SRAM macros, because the tree reaches their clock pins later than the flops and
# that moved every hold requirement on a port by the difference.
proc reference_options {clock_name} {
  foreach pin [all_registers -clock [get_clocks $clock_name] -clock_pins -edge_triggered] {
    if {![get_property [get_cells -of_objects $pin] is_memory]} {
      return [list -reference_pin $pin]
    }
  }
  return {}
}
set core_reference [reference_options core_clock]
set tap_reference {}
if {$has_tck} {
  set tap_reference [reference_options tck]
}

# Core clock ports
if {[llength $core_inputs]} {
  set_input_delay -clock core_clock -max $core_input_max {*}$core_reference $core_inputs
  set_input_delay -clock core_clock -min $core_input_min {*}$core_reference $core_inputs
}
if {[llength $core_outputs]} {
  set_output_delay -clock core_clock -max $core_output_max {*}$core_reference $core_outputs
  set_output_delay -clock core_clock -min $core_output_min {*}$core_reference $core_outputs
}

# TAP ports
if {[llength $tap_inputs]} {
  set_input_delay -clock tck -max $tap_input_max {*}$tap_reference $tap_inputs
  set_input_delay -clock tck -min $tap_input_min {*}$tap_reference $tap_inputs
}
if {[llength $tap_outputs]} {
  set_output_delay -clock tck -max $tap_output_max {*}$tap_reference $tap_outputs
  set_output_delay -clock tck -min $tap_output_min {*}$tap_reference $tap_outputs
}

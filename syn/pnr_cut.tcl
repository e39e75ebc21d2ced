# Cut one layout part out of the hierarchical netlist

yosys -import

set part $::env(RL_PART)
set units {rl_ora rl_bira rl_access rl_repair}

# Read cells and macros as blackboxes
foreach lib $::env(RL_LIBS) {
  read_liberty -lib $lib
}
read_verilog $::env(RL_NETLIST)
hierarchy -top rl_pnr_top

if {$part eq "mem"} {
  # Turn the large units into ports of the top level
  set cells {}
  foreach unit $units {
    lappend cells "rl_pnr_top/t:$unit\$*"
  }
  expose -evert {*}$cells

  # Drop the clock pins of the removed units, which would only be clock feedthroughs
  delete -port rl_pnr_top/w:u_top.*.clk rl_pnr_top/w:u_top.*.tck
  hierarchy -top rl_pnr_top
  yosys rename rl_pnr_top rl_pnr_mem
} elseif {"rl_$part" in $units} {
  # Keep one unit with its own submodules
  set module [lindex [tee -q -s result.string select -list-mod "rl_${part}\$*"] 0]
  hierarchy -top $module
  yosys rename $module rl_pnr_$part
} else {
  error "unknown part $part"
}

# Write the part
stat
write_verilog -noattr $::env(RL_OUT)

# Constraints of a block synthesized on its own (ASAP7, times in picoseconds):
# the core clock on port clk, the register clock on port clk_reg where the
# block has it (the register unit), and delays of PORT_PCT percent of the
# period of its domain on every other port. A unit (its ports registered on
# both sides, as at the top level) takes 40%, as the top-level constraints
# do; a block inside a unit, whose ports wire straight to the unit's flops,
# takes less. The minimum delays and the clock crossing are those of the
# top-level constraints (see there): 0 ps on inputs and -35 ps on outputs,
# a registered neighbour; crossing paths bounded to one destination period.
# Path groups separate flop-to-flop paths from paths through the ports.
set core_period 2500
set reg_period  10000
set port_pct [expr $::env(PORT_PCT) / 100.0]
create_clock -name clk -period $core_period [get_ports clk]
set has_reg_clock [expr {[llength [get_ports -quiet clk_reg]] > 0}]
if {$has_reg_clock} {
  create_clock -name clk_reg -period $reg_period [get_ports clk_reg]
  set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks clk_reg] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $reg_period \
    -from [get_clocks clk] -to [get_clocks clk_reg]
  set_false_path -hold -from [get_clocks clk_reg] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks clk_reg]
}

# Register-port domain: the AXI4-Lite port (s_axil_*) and its reset
# (rst_reg, or rst_reg_n at the top level); every other port is core.
proc nh_reg_domain_port {name} {
  return [expr {$name eq "rst_reg_n" || $name eq "rst_reg" || [string match s_axil_* $name]}]
}
set data_in [all_inputs -no_clocks]
set core_in  {}
set reg_in   {}
set core_out {}
set reg_out  {}
foreach port $data_in {
  if {[nh_reg_domain_port [get_full_name $port]]} {
    lappend reg_in $port
  } else {
    lappend core_in $port
  }
}
foreach port [all_outputs] {
  if {[nh_reg_domain_port [get_full_name $port]]} {
    lappend reg_out $port
  } else {
    lappend core_out $port
  }
}
if {!$has_reg_clock && [llength [concat $reg_in $reg_out]] > 0} {
  error "block.sdc: register-domain ports without a clk_reg port"
}
set in_min_delay  0
set out_min_delay -35
if {[llength $core_in] > 0} {
  set_input_delay -max [expr $port_pct * $core_period] -clock clk $core_in
  set_input_delay -min $in_min_delay -clock clk $core_in
}
if {[llength $core_out] > 0} {
  set_output_delay -max [expr $port_pct * $core_period] -clock clk $core_out
  set_output_delay -min $out_min_delay -clock clk $core_out
}
if {[llength $reg_in] > 0} {
  set_input_delay -max [expr $port_pct * $reg_period] -clock clk_reg $reg_in
  set_input_delay -min $in_min_delay -clock clk_reg $reg_in
}
if {[llength $reg_out] > 0} {
  set_output_delay -max [expr $port_pct * $reg_period] -clock clk_reg $reg_out
  set_output_delay -min $out_min_delay -clock clk_reg $reg_out
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 3.9 [all_outputs]
# The synchronous resets (rst, and rst_reg of the register domain) fan out
# to every control flop and are buffered only at placement; before
# placement their unbuffered nets are not timed. The layout times them
# (top-level constraints).
set reset_in [get_ports -quiet {rst rst_reg}]
if {[llength $reset_in] > 0} {
  set_false_path -from $reset_in
}
group_path -name in2reg  -from $data_in -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out  -from $data_in -to [all_outputs]

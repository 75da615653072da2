# Timing constraints of Nuthatch-NPU (ASAP7, times in picoseconds), for a
# whole configuration and for each unit laid out on its own.
# Core clock 400 MHz on port clk; register clock 100 MHz on port clk_reg where
# the design has it (the whole configuration and the register port). The two
# are asynchronous: the only crossing is the register access bridge, whose
# two-flop synchronizers are the only paths between them.
set core_period 2500
set reg_period  10000
create_clock -name clk -period $core_period [get_ports clk]
if {[llength [get_ports -quiet clk_reg]] > 0} {
  create_clock -name clk_reg -period $reg_period [get_ports clk_reg]
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks clk_reg]
}

# Port delays: 40% of the period on every input and output of each domain,
# as a registered port on the far side leaves. The register-port domain has
# rst_reg_n and s_axil_*; the core domain has every other data port.
set core_in  {}
set reg_in   {}
set core_out {}
set reg_out  {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$name eq "rst_reg_n" || [string match s_axil_* $name]} {
    lappend reg_in $port
  } else {
    lappend core_in $port
  }
}
foreach port [all_outputs] {
  if {[string match s_axil_* [get_full_name $port]]} {
    lappend reg_out $port
  } else {
    lappend core_out $port
  }
}
set_input_delay  [expr 0.4 * $core_period] -clock clk $core_in
set_output_delay [expr 0.4 * $core_period] -clock clk $core_out
if {[llength $reg_in] > 0} {
  set_input_delay [expr 0.4 * $reg_period] -clock clk_reg $reg_in
}
if {[llength $reg_out] > 0} {
  set_output_delay [expr 0.4 * $reg_period] -clock clk_reg $reg_out
}

# Drive and load of the ports: a two-times buffer in the neighbouring block
# drives each input, and each output sees about four gate loads (fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $reg_in]
set_load 3.9 [all_outputs]

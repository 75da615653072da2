# Timing constraints of Nuthatch-NPU (ASAP7, times in picoseconds).
# Core clock 400 MHz, register clock 100 MHz; the two are asynchronous and the
# only crossing is the register access bridge, whose synchronizer inputs are
# the only paths between them.
set core_period 2500
set reg_period  10000
create_clock -name clk     -period $core_period [get_ports clk]
create_clock -name clk_reg -period $reg_period  [get_ports clk_reg]
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks clk_reg]

# Port delays: 40% of the period on inputs and outputs of each domain. The
# register-port domain has rst_reg_n and s_axil_*; the core domain has every
# other data port.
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
set_input_delay  [expr 0.4 * $core_period] -clock clk     $core_in
set_input_delay  [expr 0.4 * $reg_period]  -clock clk_reg $reg_in
set_output_delay [expr 0.4 * $core_period] -clock clk     $core_out
set_output_delay [expr 0.4 * $reg_period]  -clock clk_reg $reg_out

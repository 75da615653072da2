# Constraints of a block synthesized on its own (ASAP7, times in picoseconds):
# the core clock on port clk and delays of PORT_PCT percent of the period on
# every other port. A unit (its ports registered on both sides, as at the
# top level) takes 40%, as the top-level constraints do; a block inside a
# unit, whose ports wire straight to the unit's flops, takes less.
# Path groups separate flop-to-flop paths from paths through the ports.
set core_period 2500
set port_delay [expr $::env(PORT_PCT) * $core_period / 100.0]
create_clock -name clk -period $core_period [get_ports clk]
set data_in [all_inputs -no_clocks]
set_input_delay  $port_delay -clock clk $data_in
set_output_delay $port_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_in
set_load 3.9 [all_outputs]
# The synchronous reset fans out to every control flop and is buffered only
# at placement; before placement its unbuffered net is not timed.
set reset_in [get_ports -quiet rst]
if {[llength $reset_in] > 0} {
  set_false_path -from $reset_in
}
group_path -name in2reg  -from $data_in -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out  -from $data_in -to [all_outputs]

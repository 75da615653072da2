# Additions to the top-level constraints for timing before placement only.
# The synchronized resets fan out to every control flop and are buffered at
# placement; before placement their unbuffered nets are not timed.
set_false_path -from [get_cells -quiet {u_top.u_rst_core.* u_top.u_rst_reg.*}]
# Path groups separate flop-to-flop paths from paths through the ports.
set data_in [all_inputs -no_clocks]
group_path -name in2reg  -from $data_in -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2out  -from $data_in -to [all_outputs]

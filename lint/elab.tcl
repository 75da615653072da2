# Yosys elaboration check of one configuration: reads the whole design through
# slang and fails on an unintended latch, a combinational loop, an undriven or
# a multiply driven net. The only intended latch is the clock-gate model.
set top $::env(TOP)
yosys read_slang -f $::env(FILELIST) --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u a:src=*nh_clock_gate.v* %d
yosys check -assert
yosys stat -top $top

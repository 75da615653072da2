# Yosys elaboration check of one configuration: reads the whole design through
# slang and fails on an unintended latch, a combinational loop, an undriven or
# a multiply driven net. The only intended latch is the clock-gate model.
#
# The PE pair is checked once, as a module of its own, and the rest of the
# configuration with every PE pair instance as a box (its ports only): read
# flat, the 256 pairs of the macrocell are most of its netlist, and the
# latch pass's time grows faster than linearly with one module's size (the
# flat macrocell took about 20 GB and ten minutes). The two runs together
# check what the flat run checks:
# - latches, undriven and multiply driven nets inside the pair: the pair's
#   run (its outputs count as used, its inputs as driven);
# - the nets between the pairs and the rest: the configuration's run, where
#   the box's inputs count as used and its outputs as drivers;
# - loops: those outside the pairs in the configuration's run; a loop that
#   entered a pair would need a combinational path from one of its inputs to
#   one of its outputs, and the pair's run fails on any such path (so it is
#   stricter than the flat run there: the array's pairs register every
#   output);
# - every pair instance has the parameter values of the pair's run, or the
#   configuration's run fails.
set top $::env(TOP)
set pair nh_pe_pair
set pair_params {OPD_W 9 W4 5 BOPD_W 10 ACC_W 32}
set seq_cells {$dff,$dffe,$adff,$adffe,$sdff,$sdffe,$sdffce,$dffsr,$dffsre,$aldff,$aldffe,$dlatch,$adlatch,$dlatchsr,$sr,$ff}
set latches {t:$dlatch t:$adlatch t:$dlatchsr %u %u a:src=*nh_clock_gate.v* %d}

# The configuration, every PE pair a box.
yosys read_slang -f $::env(FILELIST) --top $top --blackboxed-module $pair
yosys hierarchy -check -top $top
yosys select -assert-min 1 t:$pair
set same [list t:$pair]
foreach {name value} $pair_params {
  lappend same r:$name=$value %i
}
yosys select -assert-none t:$pair {*}$same %d
yosys proc
yosys opt_clean
yosys select -assert-none {*}$latches
yosys check -assert
yosys stat -top $top

# The PE pair with the parameters of its instances.
yosys design -reset
set gopts {}
foreach {name value} $pair_params {
  lappend gopts -G $name=$value
}
yosys read_slang -f $::env(FILELIST) --top $pair {*}$gopts
yosys hierarchy -check -top $pair
yosys proc
yosys opt_clean
yosys select -assert-none {*}$latches
yosys check -assert
yosys select -assert-none i:* %co*:-$seq_cells o:* %i
yosys stat -top $pair

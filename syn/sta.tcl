# OpenSTA timing of a synthesized netlist at the slow corner.
# Environment:
#   TOP      top module of the netlist
#   NETLIST  gate-level Verilog from synth.tcl
#   LIBS     Liberty files (standard cells and any macros in the netlist)
#   SDC      constraint files, read in order (clocks, port delays)
#   PATHS    number of worst setup paths to report
suppress_msg 1212
foreach l $::env(LIBS) {
  read_liberty $l
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
foreach sdc $::env(SDC) {
  read_sdc $sdc
}

# Unclocked flops, several clocks on one flop and combinational loops are
# errors. Endpoints reached only from the untimed reset are unconstrained
# by design before placement, so they are not counted here.
puts "== check_setup"
check_setup -verbose -multiple_clock -no_clock -loops -generated_clocks
puts "== report_checks"
report_checks -path_delay max -group_path_count $::env(PATHS) -endpoint_path_count 1 \
  -fields {slew cap fanout} -digits 1
puts "== report_wns"
report_wns -digits 1
puts "== report_tns"
report_tns -digits 1
puts "== report_worst_slack"
report_worst_slack -max -digits 1
exit

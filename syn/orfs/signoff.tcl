# Sign-off check of a finished layout, run by the OpenROAD flow's "run"
# target after "finish": the final database with its extracted parasitics at
# the slow (WC) and fast (BC) corners. Prints one line per corner, one for
# the inputs without a checked path, one for routing and a verdict, which
# fails when a setup or hold slack is negative, a signal net has no
# routing, or the detailed router left a violation; the worst paths from
# the register-domain inputs and across the clock crossing go to the log.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "signoff: result FAIL (no extracted parasitics)"
  exit 1
}
read_spef $spef

set fail 0
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold  [sta::worst_slack -corner $corner -min]
  puts [format "signoff: corner %s setup WNS %.1f ps hold WNS %.1f ps" $corner $setup $hold]
  if {$setup < 0 || $hold < 0} {
    set fail 1
  }
}

# Port and crossing paths, in the log: the worst setup and hold path from
# the register-domain inputs (rst_reg, s_axil_*: clocked by clk_reg) and
# the bounded clock-crossing paths of the register bridge, at each corner.
# An input from which no path is checked is listed (an input that drives no
# flop or output, such as an ignored AXI protection field, has none).
set reg_in {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$name eq "rst_reg" || $name eq "rst_reg_n" || [string match s_axil_* $name]} {
    lappend reg_in $port
  }
}
foreach corner $::env(CORNERS) {
  if {[llength $reg_in] > 0} {
    puts "== register-domain inputs, corner $corner"
    report_checks -corner $corner -from $reg_in -path_delay min_max -digits 1
  }
  if {[llength [all_clocks]] > 1} {
    puts "== clock crossing, corner $corner"
    report_checks -corner $corner -from [get_clocks clk_reg] -to [get_clocks clk] \
      -digits 1
    report_checks -corner $corner -from [get_clocks clk] -to [get_clocks clk_reg] \
      -digits 1
  }
}
set untimed {}
foreach port [all_inputs -no_clocks] {
  if {[llength [find_timing_paths -from $port -path_delay min_max]] == 0} {
    lappend untimed [get_full_name $port]
  }
}
puts "signoff: inputs [llength [all_inputs -no_clocks]], without a checked path\
  [llength $untimed][expr {[llength $untimed] ? ": [join $untimed]" : ""}]"

# A signal net that connects two or more pins and has no wire is unrouted.
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  set type [$net getSigType]
  if {$type ne "SIGNAL" && $type ne "CLOCK" && $type ne "RESET"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Violations left by the detailed router, one "violation type" entry each.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc 0
if {[file exists $drc_file]} {
  set fh [open $drc_file r]
  foreach line [split [read $fh] "\n"] {
    if {[string match "violation type*" $line]} {
      incr drc
    }
  }
  close $fh
}
puts "signoff: routing $nets nets, $unrouted unrouted, $drc detailed-route violations"
if {$unrouted > 0 || $drc > 0} {
  set fail 1
}
# The flow's run target pipes the output, so the verdict is a line too.
puts "signoff: result [expr {$fail ? "FAIL" : "PASS"}]"
exit $fail

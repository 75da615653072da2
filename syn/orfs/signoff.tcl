# Sign-off check of a finished layout, run by the OpenROAD flow's "run"
# target after "finish": the final database with its extracted parasitics at
# the slow (WC) and fast (BC) corners. Prints one line per corner, one for
# routing and a verdict, which fails when a setup or hold slack is negative,
# a signal net has no routing, or the detailed router left a violation.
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

# Additions to the top-level constraints for timing before placement only.
# The synchronized resets fan out to every control flop and are buffered at
# placement; before placement their unbuffered nets are not timed. The
# synchronizer flops are named as in a flat netlist or in a hierarchical one.
# Paths stay in the default path groups, one per capturing clock.
# In a hierarchical netlist the flops sit one level down, in the two-flop
# synchronizer cell (u_sync) of each reset synchronizer.
set rst_sync [get_cells -quiet {u_top.u_rst_core.* u_top.u_rst_reg.*}]
if {[llength $rst_sync] == 0} {
  set rst_sync [get_cells -quiet {u_top/u_rst_core/u_sync/* u_top/u_rst_reg/u_sync/*}]
}
if {[llength $rst_sync] == 0} {
  set rst_sync [get_cells -quiet {u_top/u_rst_core/* u_top/u_rst_reg/*}]
}
if {[llength $rst_sync] == 0} {
  error "preplace.sdc: no reset synchronizer cells found"
}
set_false_path -from $rst_sync

# Timing constraints of Nuthatch-NPU (ASAP7, times in picoseconds), for a
# whole configuration and for each unit laid out on its own.
# Core clock 400 MHz on port clk; register clock 100 MHz on port clk_reg where
# the design has it (the whole configuration and the register unit).
set core_period 2500
set reg_period  10000
create_clock -name clk -period $core_period [get_ports clk]
set has_reg_clock [expr {[llength [get_ports -quiet clk_reg]] > 0}]
if {$has_reg_clock} {
  create_clock -name clk_reg -period $reg_period [get_ports clk_reg]
}

# Clock crossing. The two clocks are unrelated; the only paths between them
# are those of the register access bridge (the request/acknowledge crossing
# cell of nh_reg_bridge, u_bridge/u_cdc in the register unit):
#   s_req_tgl_reg  -> u_sync_req (clk)      request toggle, two-flop synchronizer
#   s_data_reg     -> d_data_reg (clk)      held request word, 49 bits
#   d_ack_tgl_reg  -> u_sync_ack (clk_reg)  acknowledge toggle, two-flop synchronizer
#   d_ack_data_reg -> s_ack_data_reg (clk_reg)  held response word, 33 bits
# The held words have no synchronizer: they are right only if they arrive
# before their toggle has passed the two synchronizer flops and the edge
# detect, about two destination periods after the toggle's launch. Every
# crossing path is therefore bounded to one destination period of data path
# delay (clock latency left out, as OpenSTA's equivalent of
# -datapath_only), which leaves a period of margin on the held words and
# bounds the toggles' skew against them. Hold is not checked across the
# crossing: the clocks have no phase relation, the toggles are resolved by
# the synchronizers, and the held words do not change while captured.
if {$has_reg_clock} {
  set_max_delay -ignore_clock_latency $core_period \
    -from [get_clocks clk_reg] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $reg_period \
    -from [get_clocks clk] -to [get_clocks clk_reg]
  set_false_path -hold -from [get_clocks clk_reg] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks clk_reg]
}

# Port domains. The register-port domain has the AXI4-Lite port (s_axil_*)
# and its reset: rst_reg_n at the top level, the synchronized rst_reg on the
# register unit laid out alone. Every other data port is in the core domain.
# A register-domain port on a design without clk_reg is an error.
proc nh_reg_domain_port {name} {
  return [expr {$name eq "rst_reg_n" || $name eq "rst_reg" || [string match s_axil_* $name]}]
}
set core_in  {}
set reg_in   {}
set core_out {}
set reg_out  {}
foreach port [all_inputs -no_clocks] {
  if {[nh_reg_domain_port [get_full_name $port]]} {
    lappend reg_in $port
  } else {
    lappend core_in $port
  }
}
foreach port [all_outputs] {
  if {[nh_reg_domain_port [get_full_name $port]]} {
    lappend reg_out $port
  } else {
    lappend core_out $port
  }
}
if {!$has_reg_clock && [llength [concat $reg_in $reg_out]] > 0} {
  error "nh_npu.sdc: register-domain ports without a clk_reg port"
}

# Port delays. Latest arrival (-max): 40% of the period on every input and
# output of each domain, as a registered port on the far side leaves with
# its wiring. Earliest (-min), for hold: the neighbour is a flop of the same
# clock. Its output is taken to change at the clock edge itself (0 ps, no
# earlier than any flop's clock-to-output), and its input must be held for
# a flop's hold time after the edge (the RVT flip-flop's hold at the fast
# corner is at most about 32 ps: -35 ps of output delay).
# The edge is the one at the neighbour's clock pin. The neighbour is a leaf
# of the same balanced clock tree, so its clock arrives with the insertion
# delay of this design's own leaves: every port delay is taken from the
# clock arrival at a reference leaf, a flop whose clock pin is on the clock
# port's net (no clock gate in between). Before clock tree synthesis the
# clocks are ideal and the reference adds nothing; after it, an input is
# not required to be held past a neighbour's edge that this design's own
# tree delays, and an output is checked against the neighbour's delayed
# edge.
# The first flop clock pin among pins; pins of hierarchical instances (no
# library cell: NULL) are passed over.
proc nh_flop_clock_pin {pins} {
  foreach pin $pins {
    if {[get_property $pin direction] ne "input"} {
      continue
    }
    set lib_cell [get_lib_cells -quiet -of_objects [get_cells -of_objects $pin]]
    if {[llength $lib_cell] == 0 || $lib_cell eq "NULL"} {
      continue
    }
    if {[string match DFF* [get_property $lib_cell name]]} {
      return $pin
    }
  }
  return ""
}
# A laid-out unit is flat: the flop is on the clock port's net. In a netlist
# with the hierarchy kept (make synth) the net's pins on the top level are
# those of hierarchical instances, and the flop is found among the leaf pins
# that the net reaches through them.
proc nh_reference_leaf {clock_port} {
  set net [get_nets -quiet $clock_port]
  set leaf [nh_flop_clock_pin [get_pins -quiet -of_objects $net]]
  if {$leaf eq "" && $net ne ""} {
    set pins {}
    set iter [$net connected_pin_iterator]
    while {[$iter has_next]} {
      set pin [$iter next]
      if {[$pin is_leaf]} {
        lappend pins $pin
      }
    }
    $iter finish
    set leaf [nh_flop_clock_pin $pins]
  }
  if {$leaf eq ""} {
    error "nh_npu.sdc: no flop clocked straight from $clock_port"
  }
  return $leaf
}
set in_min_delay  0
set out_min_delay -35
set core_ref [nh_reference_leaf clk]
set core_io  [list -clock clk -reference_pin $core_ref]
set_input_delay  -max [expr 0.4 * $core_period] {*}$core_io $core_in
set_input_delay  -min $in_min_delay {*}$core_io $core_in
set_output_delay -max [expr 0.4 * $core_period] {*}$core_io $core_out
set_output_delay -min $out_min_delay {*}$core_io $core_out
if {[llength [concat $reg_in $reg_out]] > 0} {
  set reg_ref [nh_reference_leaf clk_reg]
  set reg_io  [list -clock clk_reg -reference_pin $reg_ref]
}
if {[llength $reg_in] > 0} {
  set_input_delay -max [expr 0.4 * $reg_period] {*}$reg_io $reg_in
  set_input_delay -min $in_min_delay {*}$reg_io $reg_in
}
if {[llength $reg_out] > 0} {
  set_output_delay -max [expr 0.4 * $reg_period] {*}$reg_io $reg_out
  set_output_delay -min $out_min_delay {*}$reg_io $reg_out
}

# Drive and load of the ports: a two-times buffer in the neighbouring block
# drives each input, and each output sees about four gate loads (fF).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $core_in $reg_in]
set_load 3.9 [all_outputs]

# Yosys synthesis of one module to ASAP7 standard cells (slow corner, RVT).
# Environment:
#   TOP       module to synthesize
#   FILELIST  slang command file (sources and include directories)
#   PARAMS    parameter overrides of TOP, "NAME=VALUE ..." (may be empty)
#   DFF_LIB   Liberty of the sequential cells (flop mapping)
#   LIBS      Liberty files of all standard cells (logic mapping)
#   DONT_USE  cell name patterns excluded from mapping
#   RAM_LIB   optional: Yosys memory library of the SRAM macros; memories
#             of the RAM wrappers' macro branch are mapped to it, with
#             RAM_MAP as the techmap file from its cells to the macros and
#             MACRO_LIBS as the macros' Liberty files
#   ABC_SCRIPT optional: abc script; the flow's speed script by default,
#             "default" for the built-in script of Yosys
#   FLATTEN   optional: 0 keeps the module hierarchy (default: flatten)
#   PERIOD    clock period in ps (delay target of abc)
#   FLOW_HOME the OpenROAD flow: the Kogge-Stone carry map and the abc
#             speed script are the flow's own
#   NETLIST   output gate-level Verilog
set top $::env(TOP)
set period $::env(PERIOD)

set gopts {}
foreach p $::env(PARAMS) {
  lappend gopts -G $p
}
set dont_use {}
foreach c $::env(DONT_USE) {
  lappend dont_use -dont_use $c
}
set liberty {}
foreach l $::env(LIBS) {
  lappend liberty -liberty $l
}

# Standard cells as blackboxes, so that checks see their port directions.
foreach l $::env(LIBS) {
  yosys read_liberty -lib -ignore_miss_dir -setattr blackbox $l
}
if {[info exists ::env(MACRO_LIBS)]} {
  foreach l $::env(MACRO_LIBS) {
    yosys read_liberty -lib -ignore_miss_dir -setattr blackbox $l
  }
}
# FLATTEN=0 keeps the hierarchy: abc then maps one module at a time, which
# keeps the run of a whole configuration short. With the hierarchy kept the
# slang front end would elaborate a module body per instance (the 1,024 PE
# halves of the macrocell array, each mapped by its own abc run); instance
# caching makes instances with the same parameters share one module, so
# each distinct module is mapped once.
set flatten -flatten
set keep {}
if {[info exists ::env(FLATTEN)] && $::env(FLATTEN) eq "0"} {
  set flatten {}
  set keep [list --keep-hierarchy --disable-instance-caching=false]
}
yosys read_slang -f $::env(FILELIST) --top $top {*}$keep {*}$gopts
yosys hierarchy -check -top $top
# As the flow synthesizes: the Kogge-Stone carry map, and no generic abc
# pass inside synth (abc maps to the cells once, below).
set extra_map [list -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v -noabc]
set abc_script [list -script $::env(FLOW_HOME)/scripts/abc_speed.script]
if {[info exists ::env(ABC_SCRIPT)] && $::env(ABC_SCRIPT) eq "default"} {
  set abc_script {}
}
yosys synth -top $top {*}$flatten -run :fine {*}$extra_map

# Memories of the RAM wrappers' macro branch (arrays over the flop limit)
# go to the SRAM macros; every other memory becomes flops.
if {[info exists ::env(RAM_LIB)] && $::env(RAM_LIB) ne ""} {
  yosys memory_libmap -lib $::env(RAM_LIB) t:\$mem_v2 */*g_macro* %i
  yosys techmap -map $::env(RAM_MAP)
}
yosys synth -top $top {*}$flatten -run fine: {*}$extra_map

yosys dfflibmap -liberty $::env(DFF_LIB) {*}$dont_use
yosys opt -purge
# abc as the flow runs it: speed script, input drive and output load.
set constr_file $::env(NETLIST).abc.constr
set constr [open $constr_file w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc {*}$abc_script -constr $constr_file -D $period {*}$liberty {*}$dont_use
yosys opt_clean -purge
yosys setundef -zero
yosys splitnets -ports
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys autoname
yosys check -assert
# The cell report counts the macros' area too.
set stat_liberty $liberty
if {[info exists ::env(MACRO_LIBS)]} {
  foreach l $::env(MACRO_LIBS) {
    lappend stat_liberty -liberty $l
  }
}
yosys tee -o $::env(NETLIST).stat stat -top $top {*}$stat_liberty
yosys write_verilog -noattr -noexpr -nohex -nodec $::env(NETLIST)

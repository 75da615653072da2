# Equivalence of the two views of nh_cg_reg (gated clock and enable
# register) with clk, en and d free at every formal step (multiclock), by
# k-induction, one task per width, and a cover task.
[tasks]
w1 prove
w8 prove
cover_w4 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
multiclock on

[engines]
smtbmc yices

[script]
w1: read_slang -I. -G W=1 nh_clock_gate.v nh_cg_reg.v prop.sv --top nh_cg_reg_prop
w8: read_slang -I. -G W=8 nh_clock_gate.v nh_cg_reg.v prop.sv --top nh_cg_reg_prop
cover_w4: read_slang -I. -G W=4 nh_clock_gate.v nh_cg_reg.v prop.sv --top nh_cg_reg_prop
prep -top nh_cg_reg_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_clock_gate.v ../../rtl/common/nh_clock_gate.v
nh_cg_reg.v ../../rtl/common/nh_cg_reg.v
prop.sv nh_cg_reg_prop.sv

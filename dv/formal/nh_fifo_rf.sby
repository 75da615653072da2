# Proof of nh_fifo_rf (entries on gated clocks, clk a free input:
# multiclock) by k-induction, one task per DEPTH (2, 3, 4, 5, 8: power-of-two
# and wrapping pointer depths), and a cover task that reaches the checked
# situations at DEPTH 3.
[tasks]
depth2 prove
depth3 prove
depth4 prove
depth5 prove
depth8 prove
cover_depth3 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
multiclock on

[engines]
smtbmc yices

[script]
depth2: read_slang -I. -G DEPTH=2 nh_clock_gate.v nh_fifo_rf.v prop.sv --top nh_fifo_rf_prop
depth3: read_slang -I. -G DEPTH=3 nh_clock_gate.v nh_fifo_rf.v prop.sv --top nh_fifo_rf_prop
depth4: read_slang -I. -G DEPTH=4 nh_clock_gate.v nh_fifo_rf.v prop.sv --top nh_fifo_rf_prop
depth5: read_slang -I. -G DEPTH=5 nh_clock_gate.v nh_fifo_rf.v prop.sv --top nh_fifo_rf_prop
depth8: read_slang -I. -G DEPTH=8 nh_clock_gate.v nh_fifo_rf.v prop.sv --top nh_fifo_rf_prop
cover_depth3: read_slang -I. -G DEPTH=3 nh_clock_gate.v nh_fifo_rf.v prop.sv --top nh_fifo_rf_prop
prep -top nh_fifo_rf_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_clock_gate.v ../../rtl/common/nh_clock_gate.v
nh_fifo_rf.v ../../rtl/common/nh_fifo_rf.v
prop.sv nh_fifo_rf_prop.sv

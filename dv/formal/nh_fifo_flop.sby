# Proof of nh_fifo_flop by k-induction, one task per DEPTH (1, 2, 3, 4, 5,
# 8, 16: power-of-two and wrapping pointer depths), and a cover task that
# reaches the checked situations at DEPTH 5.
[tasks]
depth1 prove
depth2 prove
depth3 prove
depth4 prove
depth5 prove
depth8 prove
depth16 prove
cover_depth5 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
depth1: read_slang -I. -G DEPTH=1 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
depth2: read_slang -I. -G DEPTH=2 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
depth3: read_slang -I. -G DEPTH=3 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
depth4: read_slang -I. -G DEPTH=4 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
depth5: read_slang -I. -G DEPTH=5 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
depth8: read_slang -I. -G DEPTH=8 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
depth16: read_slang -I. -G DEPTH=16 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
cover_depth5: read_slang -I. -G DEPTH=5 nh_fifo_flop.v prop.sv --top nh_fifo_flop_prop
prep -top nh_fifo_flop_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_fifo_flop.v ../../rtl/common/nh_fifo_flop.v
prop.sv nh_fifo_flop_prop.sv

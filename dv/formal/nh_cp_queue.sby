# Proof of nh_cp_queue (the cell has no parameters: 16 entries of 512 bits
# on gated clocks, 16 parity bits each) by k-induction with clk a free input
# (multiclock, depth 2): the injection control (inj_done after each injected
# write) and the all-zero read. A cover task reaches an injected read with
# its parity error, a clean read in the cycle of inj_done and an arm pulse
# in the cycle of an injected write.
[tasks]
entries16 prove
cover_entries16 cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
multiclock on

[engines]
smtbmc yices

[script]
read_slang -I. nh_clock_gate.v nh_cp_queue.v prop.sv --top nh_cp_queue_prop
prep -top nh_cp_queue_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_clock_gate.v ../../rtl/common/nh_clock_gate.v
nh_cp_queue.v ../../rtl/cmdproc/nh_cp_queue.v
prop.sv nh_cp_queue_prop.sv

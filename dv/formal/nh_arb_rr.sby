# Proof of nh_arb_rr by k-induction, one task per requester count, and a
# cover task that reaches the longest wait at N = 5.
[tasks]
n2 prove
n3 prove
n5 prove
n8 prove
n16 prove
cover_n5 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
n2: read_slang -I. -G N=2 nh_arb_rr.v prop.sv --top nh_arb_rr_prop
n3: read_slang -I. -G N=3 nh_arb_rr.v prop.sv --top nh_arb_rr_prop
n5: read_slang -I. -G N=5 nh_arb_rr.v prop.sv --top nh_arb_rr_prop
n8: read_slang -I. -G N=8 nh_arb_rr.v prop.sv --top nh_arb_rr_prop
n16: read_slang -I. -G N=16 nh_arb_rr.v prop.sv --top nh_arb_rr_prop
cover_n5: read_slang -I. -G N=5 nh_arb_rr.v prop.sv --top nh_arb_rr_prop
prep -top nh_arb_rr_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_arb_rr.v ../../rtl/common/nh_arb_rr.v
prop.sv nh_arb_rr_prop.sv

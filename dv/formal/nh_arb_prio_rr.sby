# Proof of nh_arb_prio_rr by k-induction, one task per requester count and
# priority width, and a cover task that reaches the longest wait and a
# lower level waiting at N = 5.
[tasks]
n2p2 prove
n3p2 prove
n5p2 prove
n8p2 prove
n16p2 prove
n5p1 prove
n3p3 prove
cover_n5p2 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
n2p2: read_slang -G N=2 -G PW=2 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
n3p2: read_slang -G N=3 -G PW=2 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
n5p2: read_slang -G N=5 -G PW=2 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
n8p2: read_slang -G N=8 -G PW=2 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
n16p2: read_slang -G N=16 -G PW=2 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
n5p1: read_slang -G N=5 -G PW=1 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
n3p3: read_slang -G N=3 -G PW=3 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
cover_n5p2: read_slang -G N=5 -G PW=2 nh_arb_rr.v nh_arb_prio_rr.v prop.sv --top nh_arb_prio_rr_prop
prep -top nh_arb_prio_rr_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_arb_rr.v ../../rtl/common/nh_arb_rr.v
nh_arb_prio_rr.v ../../rtl/common/nh_arb_prio_rr.v
prop.sv nh_arb_prio_rr_prop.sv

# Proof of nh_skid_buf by k-induction, and a cover task that reaches the
# checked situations.
[tasks]
w8 prove
cover_w8 cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I. -G W=8 nh_skid_buf.v prop.sv --top nh_skid_buf_prop
prep -top nh_skid_buf_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_skid_buf.v ../../rtl/common/nh_skid_buf.v
prop.sv nh_skid_buf_prop.sv

# Proof of nh_cdc_req_ack with two free-running unrelated clocks
# (multiclock), by k-induction over formal steps, and a cover task that
# completes two transfers.
[tasks]
w4 prove
cover_w4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 48
multiclock on

[engines]
smtbmc yices

[script]
read_slang -I. -G W=4 -G ACK_W=4 nh_sync2.v nh_cdc_req_ack.v prop.sv --top nh_cdc_req_ack_prop
prep -top nh_cdc_req_ack_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
nh_sync2.v ../../rtl/common/nh_sync2.v
nh_cdc_req_ack.v ../../rtl/common/nh_cdc_req_ack.v
prop.sv nh_cdc_req_ack_prop.sv

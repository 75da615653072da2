# Proof of nh_rf_1r1w in its register-file branch (words and read register
# on gated clocks, clk a free input: multiclock) by k-induction, one task per
# size (WORDS 4, and WORDS 3 whose address 3 selects no word), and a cover
# task.
[tasks]
words4 prove
words3 prove
cover_words4 cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24
multiclock on

[engines]
smtbmc yices

[script]
words4: read_slang -I. -G WORDS=4 -G W=4 cg.v ram.v rf.v prop.sv --top nh_rf_1r1w_prop
words3: read_slang -I. -G WORDS=3 -G W=4 cg.v ram.v rf.v prop.sv --top nh_rf_1r1w_prop
cover_words4: read_slang -I. -G WORDS=4 -G W=4 cg.v ram.v rf.v prop.sv --top nh_rf_1r1w_prop
prep -top nh_rf_1r1w_prop

[files]
nh_defs.vh ../../rtl/include/nh_defs.vh
cg.v ../../rtl/common/nh_clock_gate.v
ram.v ../../rtl/common/nh_ram_1r1w.v
rf.v ../../rtl/common/nh_rf_1r1w.v
prop.sv nh_rf_1r1w_prop.sv

# Equivalence of mutant M12 (a deliberate test bug in the lint sink of the
# unused array edge outputs) with the design: nh_mac_array in the smallcell
# configuration, the unmutated copy under gold/ and the mutant under gate/.
# Both sides read the synthesis view of the clock-gated registers. The PE
# pairs are black boxes on both sides: the mutant changes one line of
# nh_mac_array.v and no file below it, so the pairs are the same module in
# gold and gate, and their outputs enter the proof as matched free inputs.
# One partition for the whole module: a partition per bit (about 17,600)
# does not finish within the run's time limit.
[gold]
read_slang --keep-hierarchy -I gold/rtl/include --top nh_mac_array -G ARRAY_ROWS=4 -G ARRAY_COLS=4 -G DR_ROWS=1 gold/rtl/common/nh_clock_gate.v gold/rtl/common/nh_cg_reg.v gold/rtl/common/nh_lzc.v gold/rtl/array/nh_add_bk.v gold/rtl/array/nh_mul_csa.v gold/rtl/array/nh_fp32_add.v gold/rtl/array/nh_pe_mul.v gold/rtl/array/nh_pe_acc.v gold/rtl/array/nh_pe_bf16.v gold/rtl/array/nh_pe_pair.v gold/rtl/array/nh_mac_array.v
blackbox nh_pe_pair*
hierarchy -top nh_mac_array

[gate]
read_slang --keep-hierarchy -I gate/rtl/include --top nh_mac_array -G ARRAY_ROWS=4 -G ARRAY_COLS=4 -G DR_ROWS=1 gate/rtl/common/nh_clock_gate.v gate/rtl/common/nh_cg_reg.v gate/rtl/common/nh_lzc.v gate/rtl/array/nh_add_bk.v gate/rtl/array/nh_mul_csa.v gate/rtl/array/nh_fp32_add.v gate/rtl/array/nh_pe_mul.v gate/rtl/array/nh_pe_acc.v gate/rtl/array/nh_pe_bf16.v gate/rtl/array/nh_pe_pair.v gate/rtl/array/nh_mac_array.v
blackbox nh_pe_pair*
hierarchy -top nh_mac_array

[script]
prep -top nh_mac_array
memory_map
opt_clean

[collect *]
group *

[strategy sat]
use sat
depth 2

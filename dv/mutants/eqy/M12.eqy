# Equivalence of mutant M12 (a deliberate test bug in the lint sink of the
# unused array edge outputs) with the design: nh_mac_array in the smallcell
# configuration, the unmutated copy under gold/ and the mutant under gate/.
[gold]
read_slang -I gold/rtl/include --top nh_mac_array -G ARRAY_ROWS=4 -G ARRAY_COLS=4 -G DR_ROWS=1 gold/rtl/array/nh_pe_mul.v gold/rtl/array/nh_pe_acc.v gold/rtl/array/nh_pe_pair.v gold/rtl/array/nh_mac_array.v

[gate]
read_slang -I gate/rtl/include --top nh_mac_array -G ARRAY_ROWS=4 -G ARRAY_COLS=4 -G DR_ROWS=1 gate/rtl/array/nh_pe_mul.v gate/rtl/array/nh_pe_acc.v gate/rtl/array/nh_pe_pair.v gate/rtl/array/nh_mac_array.v

[script]
prep -top nh_mac_array
memory_map
opt_clean

[strategy sat]
use sat
depth 2

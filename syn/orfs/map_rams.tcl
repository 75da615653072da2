# Memory mapping step of the OpenROAD flow's synthesis (run after the
# design is read): the RAM wrappers' arrays above the flop limit, the
# memories of their macro branch, become the platform's fakeram macros;
# every other memory stays for the flow to map to flops.
proc
opt_clean
memory -nomap
memory_libmap -lib $::env(NH_RAM_LIB) t:\$mem_v2 */*g_macro* %i
techmap -map $::env(NH_RAM_MAP)

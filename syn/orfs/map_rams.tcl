# Memory mapping step of the OpenROAD flow's synthesis, sourced as Tcl after
# the design is read: the RAM wrappers' arrays above the flop limit, the
# memories of their macro branch, become the platform's fakeram macros;
# every other memory stays for the flow to map to flops. Each command goes
# through "yosys" because Tcl has commands of the same names (proc).
yosys proc
yosys opt_clean
yosys memory -nomap
yosys memory_libmap -lib $::env(NH_RAM_LIB) t:\$mem_v2 */*g_macro* %i
yosys techmap -map $::env(NH_RAM_MAP)

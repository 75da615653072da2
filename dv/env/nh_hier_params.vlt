// Type-parameter declarations of the hierarchical blocks of
// dv/env/nh_hier.vlt, read by Verilator through --hierarchical-params-file.
// The PE pair has value parameters only, so nothing is declared here. The
// runner names this file because Verilator 5.052 looks a parameterized
// hierarchical block up in the top model's Verilation only when a
// parameter file is given: without one, the top model elaborates its own
// copy of every nh_pe_pair instance and never uses the block's library.

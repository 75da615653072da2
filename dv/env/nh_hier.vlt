`verilator_config
// Hierarchical Verilation of the macrocell's top-level simulation build
// (dv/run_tests.py adds --hierarchical with this file). The PE pair is
// Verilated once as a block of its own and its model is instantiated by
// every pair position of the MAC array, instead of each of the array's 256
// pairs being optimized into the top model's C++ on its own.
// Conditions a hierarchical block must keep: every instance has the same
// parameter values (OPD_W, ACC_W), so one block model serves all; nothing
// outside the block reads or drives a signal inside it by a hierarchical
// name (the testbench reaches nh_npu_top only, dv/env/nh_public.vlt), and
// the checker bound into nh_pe_bf16 is elaborated inside the block's own
// Verilation, which reads the same sources and bind files.
hier_block -module "nh_pe_pair"

`verilator_config
// Signals the testbench reads or drives through VPI. Only these are made
// public, instead of every signal of the design (which makes the
// simulator's symbol table of the macrocell hundreds of megabytes).
public_flat_rw -module "nh_npu_smallcell" -var "*"
public_flat_rw -module "nh_npu_macrocell" -var "*"
public_flat_rw -module "nh_npu_top" -var "*"
public_flat_rw -module "nh_spad_bank" -var "scrub_lost_slot"
public_flat_rw -module "nh_axi4_chk" -var "*"
public_flat_rw -module "nh_axil_chk" -var "*"
// The busy output register of each copy of the command processor: the
// lockstep upset test inverts it in one copy for one cycle.
public_flat_rw -module "nh_cmdproc" -var "busy_reg"

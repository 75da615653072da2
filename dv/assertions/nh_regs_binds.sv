// nh_regs_binds: attaches the register block checker to every nh_regs
// instance.
bind nh_regs nh_regs_chk u_nh_regs_chk (
    .clk         (clk),
    .rst         (rst),
    .eng_busy    (eng_busy),
    .eng_progress(eng_progress),
    .stall_cnt   (u_fault_mgr.u_watchdog.stall_cnt_reg),
    .expire      (u_fault_mgr.u_watchdog.expire),
    .wd_valid    (u_fault_mgr.wd_valid),
    .wd_info     (u_fault_mgr.wd_info),
    .flt_mask    (u_fault_mgr.mask_reg),
    .irq_mask    (u_regfile.irq_mask_reg),
    .irq_fault   (irq_fault)
);

// nh_spad_binds: attaches the scratchpad checkers to every instance of the
// scratchpad modules.
bind nh_spad nh_spad_chk #(.LANES(LANES)) u_nh_spad_chk (.*);
bind nh_spad_arb nh_spad_arb_chk #(
    .BANKS(BANKS),
    .LANES(LANES)
) u_nh_spad_arb_chk (.*);
bind nh_spad_bank nh_spad_bank_chk u_nh_spad_bank_chk (.*);
bind nh_spad_evt nh_spad_evt_chk #(.BANKS(BANKS)) u_nh_spad_evt_chk (.*);

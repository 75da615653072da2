// nh_cp_lscmp_chk: concurrent assertions of the lockstep comparator of the
// command processor pair, bound to nh_cp_lscmp. Checks the event of each
// run of mismatching cycles and its info against the mismatch flags, the
// compare enable after reset, the self-test injection (done only for a
// pending arm, with the chosen group's mismatch) and, since a simulation
// has no hardware faults, that no mismatch comes from anything but an
// injection: the two copies agree in every compared bit in every cycle.
// A test that corrupts one copy on purpose runs with +nh_ls_fault_test,
// which disables that last property only.
`include "nh_defs.vh"

module nh_cp_lscmp_chk (
    input logic                          clk,
    input logic                          rst,
    // Comparator state
    input logic                          cmp_en,
    input logic [   `NH_LS_GRP_NUM-1:0] mm_reg,
    input logic                          inj_pend_reg,
    input logic [     `NH_LS_GRP_W-1:0] inj_grp_reg,
    // Self-test and event ports
    input logic                          ls_inj_done,
    input logic                          flt_valid,
    input logic [        `NH_FLT_W-1:0] flt_src,
    input logic [   `NH_FLT_INFO_W-1:0] flt_info
);

  localparam int NG = `NH_LS_GRP_NUM;
  localparam int GW = `NH_LS_GRP_W;
  localparam int IW = `NH_FLT_INFO_W;
  localparam int GRP_LSB = `NH_LS_INFO_GRP_LSB;
  localparam int MASK_LSB = `NH_LS_INFO_MASK_LSB;

  // The properties hold from the first reset on (random initial values
  // before it); a reset counts once held for three cycles.
  logic       reset_seen;
  logic [1:0] reset_seen_hist;
  bit         fault_test;

  initial begin
    reset_seen = 1'b0;
    reset_seen_hist = 2'b00;
    fault_test = $test$plusargs("nh_ls_fault_test");
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  // Group of the injection taken in the previous cycle, and the info an
  // event must carry for the mismatch flags of the previous cycle.
  logic [GW-1:0] take_grp_reg;
  logic          take_in_range;
  logic [GW-1:0] lowest;
  logic [IW-1:0] info_expect;
  logic          mm_any;

  always @(posedge clk) begin
    if (inj_pend_reg && cmp_en) begin
      take_grp_reg <= inj_grp_reg;
    end
  end

  always_comb begin
    take_in_range = (int'(take_grp_reg) < NG);
    mm_any = |mm_reg;
    lowest = '0;
    for (int g = NG - 1; g >= 0; g--) begin
      if (mm_reg[g]) begin
        lowest = GW'(g);
      end
    end
    info_expect = '0;
    info_expect[GRP_LSB+:GW] = lowest;
    info_expect[MASK_LSB+:NG] = mm_reg;
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // One event in the cycle after the first mismatching cycle of a run, and
  // none otherwise.
  a_event_each_run :
  assert property ((mm_any && !$past(|mm_reg)) |=> flt_valid);
  a_event_first_of_run :
  assert property (flt_valid |-> $past(|mm_reg) && !$past(|mm_reg, 2));
  // Source LOCKSTEP, the mask of that cycle, its lowest group, nothing else.
  a_event_info :
  assert property ((mm_any && !$past(
      |mm_reg
  )) |=> flt_src == `NH_FLT_LOCKSTEP && flt_info == $past(
      info_expect
  ) && flt_info[MASK_LSB+:NG] != '0);
  // Nothing is compared before the delay lines hold outputs of cycles after
  // the reset.
  a_no_mm_before_enable :
  assert property (!$past(cmp_en) |-> mm_reg == '0);
  // A done pulse only for a pending arm taken by the compare; a group 0..4
  // mismatches in the same cycle.
  a_done_pending :
  assert property (ls_inj_done |-> $past(inj_pend_reg && cmp_en));
  a_inj_mismatch :
  assert property ((ls_inj_done && take_in_range) |-> mm_reg[take_grp_reg]);
  // No hardware faults in simulation: the only mismatch is an injection's,
  // of exactly its group.
  a_copies_agree :
  assert property (mm_any && !fault_test |->
                   ls_inj_done && take_in_range && mm_reg == (NG'(1) << take_grp_reg));

  c_event :
  cover property (flt_valid);
  for (genvar g = 0; g < NG; g++) begin : g_cov
    c_inj_group :
    cover property (ls_inj_done && mm_reg[g]);
  end

endmodule

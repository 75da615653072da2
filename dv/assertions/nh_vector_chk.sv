// nh_vector_chk: concurrent assertions for nh_vector (bound in nh_vector_binds.sv).
// Handshake stability on the tile information and drain ports, drain order
// against the fixed vector count of a tile, credit bounds, one pipeline
// source per cycle, the order hazard of the lanes' one multiplier and adder,
// the register-9 cycles of direct function results, the VECTOR window and
// the first item's bound, and abort rules, and the poison events of an
// abort raised before quiesced. The VECTOR command port and the fault event
// port are checked by nh_vec_cmd_chk.
module nh_vector_chk #(
    parameter integer VEC_LANES = 32,
    parameter integer ROWS_W    = 6,
    parameter integer ROW0_W    = 5,
    parameter integer CRED_W    = 5,
    parameter integer SLOTS     = 16,
    parameter integer NB32      = 4,
    parameter integer L         = 4,
    parameter integer TI_W      = 8
) (
    input logic clk,
    input logic rst,
    // Ports
    input logic cmd_ready,
    input logic ti_valid,
    input logic ti_ready,
    input logic [TI_W-1:0] ti_payload,
    input logic dr_valid,
    input logic dr_ready,
    input logic [VEC_LANES*32-1:0] dr_data,
    input logic [ROW0_W-1:0] dr_row0,
    input logic dr_last,
    input logic abort_req,
    // The unit's boundary register of abort_req: the abort of its logic
    input logic abort_q,
    input logic quiesced,
    input logic [L-1:0] vec_req_valid,
    // Internal state
    input logic dr_accept,
    input logic atok_inject,
    input logic vtok_inject,
    input logic vinj,
    input logic reent,
    input logic it_valid,
    input logic tile_ready,
    input logic tile_desc_err,
    input logic [CRED_W-1:0] tile_cost,
    input logic [CRED_W-1:0] it_cost,
    input logic last_vec,
    input logic [ROWS_W-1:0] rcnt_reg,
    input logic [CRED_W-1:0] credit_reg,
    input logic vcmd_pend,
    input logic vec_slot,
    input logic dr_fp,
    input logic tile_in_fp32,
    input logic [L-1:0] vec_rsp_valid,
    input logic [L-1:0] prm_dl_last,
    input logic ftab_dl_last,
    input logic [L-1:0] eng_rsp_due,
    // ACC_C partial reads: responses due, the presented tile's ACC_C flag,
    // its head vector complete, the read ordering condition at the start
    input logic [L-1:0] acc_rsp_due,
    input logic tile_acc_en,
    input logic acc_head_valid,
    // IMP_HEAD: the presented tile's flag and the vector spacing counter
    input logic tile_imp_head,
    input logic ihgap_zero,
    // First item of a VEC: pending, its reserved cycle, its reserved slots,
    // the multi-pass FIFO room; the drain's parameter and ACC_C reads taken,
    // the head stream idle
    input logic vfirst,
    input logic vfslot,
    input logic [CRED_W-1:0] rsv,
    input logic mp_room,
    // The VEC item is held in this cycle (an ATT_P1 item whose result would
    // meet another's at the reduction unit's input)
    input logic it_blk,
    // Order hazard: the presented tile's floating-point path, the VEC item's
    // VEC floating-point path, AM order, first pass (leaves at register 8)
    // and its hazard block; the direct function result cycles (register 1's
    // and register 9's), register 8's vector or ARRAY token going on
    input logic tile_fp,
    input logic k_vf,
    input logic inj_am,
    input logic it_p1,
    input logic it_ord_blk,
    input logic dslot,
    input logic dir9,
    input logic cont8,
    input logic katok8,
    input logic [L-1:0] vec_req_ready,
    input logic [L-1:0] prd_take,
    input logic [L-1:0] ard_take,
    input logic ih_idle,
    // Poison events of an abort: operand responses due to the VEC (the
    // unit's own address lines), a parameter load or ACC_C tile dropped
    // with poison seen, the decisions and every event not yet on the port
    input logic [L-1:0] ord_due,
    input logic prm_ab_pois,
    input logic acc_pev_abort,
    input logic acc_ab_pend,
    input logic vab_first,
    input logic ev_pend,
    input logic flt_valid,
    input logic [4:0] flt_src
);

  // State is meaningful only once a reset has been applied: the design starts
  // from an unknown state and its synchronized reset may be low in the first
  // cycles.
  logic rst_seen;
  initial rst_seen = 1'b0;
  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Valid and payload held until the transfer (environment protocol); an
  // abort drops the offered item.
  a_ti_stable :
  assert property (ti_valid && !ti_ready && !abort_req |=> abort_req || (ti_valid && $stable(
      ti_payload
  )));
  a_dr_stable :
  assert property (dr_valid && !dr_ready && !abort_req |=> abort_req || (dr_valid && $stable(
      dr_data
  ) && $stable(
      dr_row0
  ) && $stable(
      dr_last
  )));
  // Drain order: first row and tile end follow the fixed vector count
  a_dr_row0 :
  assert property (dr_accept |-> ROWS_W'(dr_row0) == rcnt_reg);
  a_dr_last :
  assert property (dr_accept |-> dr_last == last_vec);

  // A drain vector is accepted only for a loaded data tile with slot credit
  a_dr_tile :
  assert property (dr_accept |-> tile_ready && !tile_desc_err);
  a_dr_credit :
  assert property (dr_accept |-> credit_reg >= tile_cost);
  a_tile_cost :
  assert property (tile_ready |-> tile_cost >= CRED_W'(1) && tile_cost <= CRED_W'(NB32));
  a_credit_max :
  assert property (credit_reg <= CRED_W'(SLOTS));

  // One pipeline source per cycle
  a_src_onehot :
  assert property ($onehot0({dr_accept, atok_inject, vtok_inject, vinj, reent}));
  // The two VECTOR sources belong to different commands (one held at a time)
  a_vec_src_excl :
  assert property (!(vcmd_pend && it_valid));

  // The drain's FP32 flag agrees with the tile's input format
  a_dr_fp :
  assert property (dr_accept |-> dr_fp == tile_in_fp32);

  // Order hazard of the lanes' one FP32 multiplier and adder: an AM entry
  // (adder first: a floating-point drain vector, a VEC item in AM order)
  // never comes three cycles after an MA entry (a VEC item of the VEC
  // floating-point path, a re-entry), and an MA entry never four cycles
  // after an AM entry, so no unit's first register takes two vectors.
  wire ent_am = (dr_accept && tile_fp) || (vinj && k_vf && inj_am);
  wire ent_ma = (vinj && k_vf && !inj_am) || reent;
  a_ord_ma_am :
  assert property (ent_ma && !abort_q ##1 !abort_q ##1 !abort_q |=> !ent_am);
  a_ord_am_ma :
  assert property (ent_am && !abort_q ##1 !abort_q ##1 !abort_q ##1 !abort_q |=> !ent_ma);
  // An item waits for the hazard only after an entry of the other order
  a_ord_blk_cause :
  assert property (it_valid && it_ord_blk && k_vf && !inj_am |-> $past(ent_am, 4));
  // A direct function result takes register 9 in a cycle in which register
  // 8's item, if any, leaves there; its register-1 cycle admits only first
  // passes (they leave at register 8)
  a_dir_reg9 :
  assert property (dir9 |-> !cont8 && !katok8);
  a_dir_slot :
  assert property (dslot |-> !dr_accept && !atok_inject && !(vinj && !it_p1));

  // VECTOR window: the reserved cycle has no drain vector and no ARRAY token,
  // so a held VECTOR command enters in it
  a_vec_slot :
  assert property (vec_slot && vcmd_pend && !abort_q |-> vtok_inject);
  // In the reserved cycle a VEC item with slot credit enters unless the
  // order hazard (a floating-point drain vector four cycles before), a
  // function result's cycle or ATT_P1's entry spacing holds it; the reserved
  // cycle then repeats
  a_vec_slot_item :
  assert property (vec_slot && it_valid && (credit_reg >= it_cost) && mp_room && !reent &&
                   !it_ord_blk && !(dslot && !it_p1) && !it_blk && !abort_q |-> vinj);
  // ATT_P1's spacing never holds the first item of a VEC
  a_vf_no_blk :
  assert property (vfirst |-> !it_blk);
  // An MA item is not held by the hazard in its first VECTOR slot (the
  // floating-point drain was kept out of the cycle four before it)
  a_vec_slot_ord :
  assert property (vec_slot && !$past(vec_slot) && it_valid && k_vf && !inj_am |-> !it_ord_blk);
  a_vec_slot_repeat :
  assert property (vec_slot && it_valid && !vinj && !abort_q |=> vec_slot || abort_q);
  // First item of a VEC: its reserved cycle has no drain vector and no ARRAY
  // token, and the item enters in it once its slots are free and no
  // floating-point drain vector entered four cycles before
  a_vf_slot_ready :
  assert property (vfslot |-> !dr_ready && !atok_inject);
  a_vf_slot_item :
  assert property (vfslot && vfirst && it_valid && (credit_reg >= it_cost) && mp_room &&
                   !reent && !it_ord_blk && !abort_q |-> vinj);
  // A valid first item that did not enter has the next cycle reserved
  a_vf_wait :
  assert property (vfirst && it_valid && !vinj && !abort_q |=> vfslot || abort_q);
  // The drain and the ARRAY tokens leave the first item's slots
  a_vf_rsv_drain :
  assert property (dr_accept && $past(vfirst && !vinj) |-> credit_reg >= tile_cost + $past(rsv));
  a_vf_rsv_atok :
  assert property (atok_inject |-> credit_reg > rsv);

  // The bound of the first item ("Sources and credits", VECTOR window): an
  // item of at most NB32 slots that is valid by the 14th cycle after its
  // command's acceptance enters by the 15th unless the order hazard holds
  // it then, and by the 19th in any case (the reserved cycles that follow
  // admit no drain vector, so the hazard ends within four), provided every
  // request of the VEC lanes was granted in the cycle it was presented, no
  // parameter or ACC_C read was taken and the head stream was idle in
  // those cycles. vf_age is the number of cycles since acceptance while
  // vfirst is high.
  logic [4:0] vf_age;
  logic vf_clean;
  logic vf_rdy;
  // In the cycle abort_req rises no request is granted inside the unit.
  wire vf_stall = ((vec_req_valid & ~vec_req_ready) != '0) || (prd_take != '0) ||
      (ard_take != '0) || !ih_idle || abort_req;

  always @(posedge clk) begin
    if (rst || abort_q || !vfirst) begin
      vf_age <= 5'd1;
      vf_clean <= 1'b1;
      vf_rdy <= 1'b0;
    end else begin
      vf_age <= (vf_age == 5'd31) ? vf_age : vf_age + 5'd1;
      vf_clean <= vf_clean && !vf_stall;
      vf_rdy <= vf_rdy || (it_valid && (vf_age <= 5'd14));
    end
  end

  a_vf_bound :
  assert property (vfirst && (vf_age == 5'd15) && vf_clean && !vf_stall && vf_rdy &&
                   (it_cost <= CRED_W'(NB32)) && !it_ord_blk && !abort_q |-> vinj);
  a_vf_bound_ord :
  assert property (vfirst && (vf_age == 5'd19) && vf_clean && !vf_stall && vf_rdy &&
                   (it_cost <= CRED_W'(NB32)) && !abort_q |-> vinj);

  // A function result's re-entry cycle has no drain vector
  a_reent_no_drain :
  assert property (reent |-> !dr_ready);
  a_vec_slot_ready :
  assert property (vec_slot |-> !dr_ready);

  // Each VEC read response matches a granted read in its cycle: a parameter
  // read on any lane, a function-table image read on lane 0, an operand
  // read of the stream engine or an ACC_C partial read. The kinds share each
  // lane's request register, so no two are due together.
  a_rsp_expected :
  assert property (vec_rsp_valid == (prm_dl_last | eng_rsp_due | acc_rsp_due |
                                     {{(L - 1) {1'b0}}, ftab_dl_last}));
  a_rsp_one_kind :
  assert property (!(prm_dl_last[0] && ftab_dl_last) && !(ftab_dl_last && eng_rsp_due[0]) &&
                   ((prm_dl_last & eng_rsp_due) == '0) && ((acc_rsp_due & prm_dl_last) == '0) &&
                   ((acc_rsp_due & eng_rsp_due) == '0) && !(acc_rsp_due[0] && ftab_dl_last));

  // An ACC_C vector enters only with its partials complete
  a_acc_head :
  assert property (dr_accept && tile_acc_en |-> acc_head_valid);
  // IMP_HEAD vectors are 4 * RPV cycles apart (one dependent add per row)
  a_ih_spacing :
  assert property (dr_accept && tile_imp_head |-> ihgap_zero);

  // Abort: nothing requested while it is high; quiesced only under abort
  a_abort_no_req :
  assert property (abort_req |-> vec_req_valid == '0);
  a_quiesced :
  assert property (quiesced |-> $past(abort_req));
  a_abort_no_ready :
  assert property (abort_req |=> !dr_ready && !ti_ready && !cmd_ready);

  // The unit's address lines of the operand reads agree with the engines'
  a_ord_due :
  assert property (ord_due == eng_rsp_due);
  // A poison event pending at an abort (a dropped parameter load, ACC_C tile
  // or VEC that had a poisoned response before it, or an event held for the
  // port) is raised before the unit reports quiesced, and each of the
  // abort's poison decisions gives a POISON event within eight cycles.
  a_pend_quiesced :
  assert property (ev_pend || acc_ab_pend |-> !quiesced);
  a_pend_raised :
  assert property (prm_ab_pois || vab_first || acc_pev_abort |-> ##[1:8] flt_valid &&
                   flt_src == 5'd10);

endmodule

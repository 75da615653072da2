// nh_opseq_chk: concurrent assertions for nh_opseq (bound in nh_compute_binds.sv).
// Issue port and abort rules, tile information stability, scratchpad lane
// protocol (stable pending requests, responses only for granted reads, no
// read during abort), the zero-point lane's requests only in banks that no
// operand lane requests, bank credit bounds and bank alternation at the
// array edge, the fault event sources of the unit, poison (once a poisoned
// response of a command has arrived, every later tile information entry of
// the command carries ti_poison; its first poisoned response before an abort
// raises the POISON event before quiesced), and the checksum: each tile's expected
// sum equals an independent sum of the E2 operands, the expected-sum FIFO
// never overflows or underflows, and one pending checksum event at most.
// The tile order FIFO (ACC_C partial address and first column per tile)
// never refuses a push and holds an entry at every tile end. Column head
// mask (HM_N): the mask the column walk uses has no bit of a head without
// columns, the tile loop never holds a column block at or past N and walks
// only blocks of kept heads; a command without output rows (with HM_N: no
// kept head that has columns) has tiles of no column and reads nothing of A,
// B or the zero points. Early end (a BF16 record with a nonzero B zero point): the DESC
// event in the next cycle, no read, tile start, tile end or tile
// information push while the datapath is cleared, then the descriptor
// error entry; responses of the ended command are not counted as poison.
`include "nh_defs.vh"

module nh_opseq_chk #(
    parameter integer OPA_LANES = 4,
    parameter integer OPB_LANES  = 3,
    parameter integer WA_W       = 16,
    parameter integer TI_W       = 8,
    parameter integer SPAD_BANKS = 16,
    parameter integer ROWS       = 32,
    parameter integer COLS       = 16
) (
    input logic                      clk,
    input logic                      rst,
    // Issue port
    input logic                      cmd_valid,
    input logic                      cmd_ready,
    input logic                      busy,
    input logic                      abort_req,
    input logic                      quiesced,
    // Scratchpad lanes
    input logic [     OPA_LANES-1:0] opa_req_valid,
    input logic [     OPA_LANES-1:0] opa_req_ready,
    input logic [OPA_LANES*WA_W-1:0] opa_req_addr,
    input logic [     OPA_LANES-1:0] opa_rsp_valid,
    input logic [     OPA_LANES-1:0] opa_rsp_poison,
    input logic [     OPB_LANES-1:0] opb_req_valid,
    input logic [     OPB_LANES-1:0] opb_req_ready,
    input logic [OPB_LANES*WA_W-1:0] opb_req_addr,
    input logic [     OPB_LANES-1:0] opb_rsp_valid,
    input logic [     OPB_LANES-1:0] opb_rsp_poison,
    // Tile information
    input logic                      ti_valid,
    input logic                      ti_ready,
    input logic [          TI_W-1:0] ti_payload,
    input logic                      ti_last,
    input logic                      ti_desc_err,
    // Tile information pushes (FIFO input) and their poison flag
    input logic                      ti_push,
    input logic                      ti_push_poison,
    // Tile order FIFO: push at the k loop's take, pop at the tile's end
    input logic                      tt_push,
    input logic                      tt_ready,
    input logic                      tt_valid,
    input logic                      tile_end,
    // Fault events
    input logic                      flt_valid,
    input logic [     `NH_FLT_W-1:0] flt_src,
    // Array edge, row 0, and bank credits
    input logic                      k_valid0,
    input logic                      k_first0,
    input logic                      k_bank0,
    input logic [               1:0] credit_cnt,
    input logic                      credit_ret,
    input logic                      tile_start,
    // Checksum: E2 taps, expected-sum pushes, drained sums, events
    input logic                      cs_kv,
    input logic                      cs_first,
    input logic                      cs_last,
    input logic [          ROWS-1:0] cs_av,
    input logic [        ROWS*9-1:0] cs_a,
    input logic [          COLS-1:0] cs_bv,
    input logic [        COLS*9-1:0] cs_b,
    input logic                      cs_push,
    input logic [              31:0] cs_push_sum,
    input logic                      cs_room,
    input logic                      cs_exp_valid,
    input logic                      dr_sum_valid,
    input logic                      cs_err_valid,
    input logic                      cs_pend,
    // Command state: running, early end (the cycle it is found, the clearing
    // of the datapath), descriptor error entry; reads outstanding
    input logic                      in_run,
    input logic                      run_derr,
    input logic                      drop,
    input logic                      in_derr,
    input logic                      rd_outstanding,
    // Column head mask of the running command: N, HEAD_N, kept heads with
    // columns, no output row, no output column
    input logic [              15:0] dim_n,
    input logic                      hm_n,
    input logic [              15:0] head_n,
    input logic [              15:0] nmask,
    input logic                      zero_rows,
    // Tile loop: state, first column and head of the current block, tile
    // handoff and its column count; tile information entry columns
    input logic [               2:0] tl_state,
    input logic [              15:0] tl_n0,
    input logic [               4:0] tl_head,
    input logic                      t_valid,
    input logic [  $clog2(COLS+1)-1:0] t_cols,
    input logic [  $clog2(COLS+1)-1:0] ti_push_cols
);

  localparam integer RD_LAT = `NH_SPAD_RD_LAT;

  // Checking starts a few cycles after the first reset: before it the
  // design and its environment start from random state, and $past looks
  // back up to NH_SPAD_RD_LAT cycles.
  logic [3:0] settle_reg = 4'd0;
  always_ff @(posedge clk) begin
    if (rst) begin
      settle_reg <= 4'd1;
    end else if (settle_reg != 4'd0 && settle_reg != 4'd15) begin
      settle_reg <= settle_reg + 4'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || (settle_reg != 4'd15)); a_no_accept_in_abort :
  assert property (abort_req |-> !cmd_ready);

  a_busy_after_accept :
  assert property (cmd_valid && cmd_ready |=> busy);

  // quiesced is a register: it follows abort_req by one cycle and falls one
  // cycle after abort_req falls.
  a_quiesced_only_in_abort :
  assert property (quiesced |-> $past(abort_req));

  // Tile information: held until taken; a descriptor error is the command's
  // last entry (its only one, unless a BF16 record check ended the command
  // after the entries of earlier column blocks).
  a_ti_stable :
  assert property (ti_valid && !ti_ready && !abort_req |=> abort_req || (ti_valid && $stable(
      ti_payload
  )));

  a_tt_no_overflow :
  assert property (tt_push |-> tt_ready);

  a_tt_entry_at_end :
  assert property (tile_end |-> tt_valid);

  a_ti_desc_err_last :
  assert property (ti_valid && ti_desc_err |-> ti_last);

  // Poison of the running command: set by a poisoned response, cleared by
  // the next acceptance or an abort (responses during an abort are dropped).
  logic poisoned_reg;
  logic poison_now;
  // Responses of a command that is being ended early are not consumed.
  assign poison_now = !abort_req && !run_derr && !drop &&
      ((|(opa_rsp_valid & opa_rsp_poison)) || (|(opb_rsp_valid & opb_rsp_poison)));
  always_ff @(posedge clk) begin
    if (rst || abort_req || (cmd_valid && cmd_ready)) begin
      poisoned_reg <= 1'b0;
    end else if (poison_now) begin
      poisoned_reg <= 1'b1;
    end
  end

  a_poison_sticky :
  assert property (ti_push && (poisoned_reg || poison_now) && !abort_req |-> ti_push_poison);

  // The command's first poisoned response before an abort raises its POISON
  // event in the next cycle, also when the abort rises meanwhile, and the
  // unit does not report quiesced before that event is on the port.
  logic cmd_pois_reg;
  always_ff @(posedge clk) begin
    if (rst || (cmd_valid && cmd_ready)) begin
      cmd_pois_reg <= 1'b0;
    end else if (poison_now) begin
      cmd_pois_reg <= 1'b1;
    end
  end

  a_poison_event :
  assert property (poison_now && !cmd_pois_reg |=> flt_valid && (flt_src == `NH_FLT_POISON) &&
                   !quiesced);

  a_flt_src :
  assert property (flt_valid |-> (flt_src == `NH_FLT_DESC) || (flt_src == `NH_FLT_POISON) ||
                   (flt_src == `NH_FLT_CHECKSUM));

  // Scratchpad lanes
  a_no_read_in_abort :
  assert property (abort_req |-> (opa_req_valid == '0) && (opb_req_valid == '0));

  genvar l;
  generate
    for (l = 0; l < OPA_LANES; l = l + 1) begin : g_opa
      // An abort and an early end of the command (drop) withdraw requests
      // that are not granted, which the scratchpad allows.
      a_req_stable :
      assert property (opa_req_valid[l] && !opa_req_ready[l] && !abort_req |=> abort_req ||
          drop || (opa_req_valid[l] && $stable(
          opa_req_addr[l*WA_W+:WA_W]
      )));
      a_rsp_granted :
      assert property (opa_rsp_valid[l] |-> $past(opa_req_valid[l] && opa_req_ready[l], RD_LAT));
    end
    for (l = 0; l < OPB_LANES; l = l + 1) begin : g_opb
      // The last lane (zero points) may withdraw a request that is not
      // granted; the B operand lanes hold theirs except at an abort or an
      // early end.
      if (l < OPB_LANES - 1) begin : g_hold
        a_req_stable :
        assert property (opb_req_valid[l] && !opb_req_ready[l] && !abort_req |=> abort_req ||
            drop || (opb_req_valid[l] && $stable(
            opb_req_addr[l*WA_W+:WA_W]
        )));
      end
      a_rsp_granted :
      assert property (opb_rsp_valid[l] |-> $past(opb_req_valid[l] && opb_req_ready[l], RD_LAT));
    end
  endgenerate

  // The zero-point lane requests only a bank that no operand lane requests
  // in the same cycle, so it never takes a grant from an operand slot.
  localparam integer BANK_W = $clog2(SPAD_BANKS);
  localparam integer ZL = OPB_LANES - 1;
  function automatic logic [BANK_W-1:0] bank_of(input logic [WA_W-1:0] a);
    return a[BANK_W-1:0] ^ a[2*BANK_W-1:BANK_W];
  endfunction
  logic zp_conflict;
  always_comb begin
    zp_conflict = 1'b0;
    for (int i = 0; i < OPA_LANES; i++) begin
      if (opa_req_valid[i] && bank_of(
              opa_req_addr[i*WA_W+:WA_W]
          ) == bank_of(
              opb_req_addr[ZL*WA_W+:WA_W]
          )) begin
        zp_conflict = 1'b1;
      end
    end
    for (int i = 0; i < ZL; i++) begin
      if (opb_req_valid[i] && bank_of(
              opb_req_addr[i*WA_W+:WA_W]
          ) == bank_of(
              opb_req_addr[ZL*WA_W+:WA_W]
          )) begin
        zp_conflict = 1'b1;
      end
    end
  end

  a_zp_free_bank :
  assert property (opb_req_valid[ZL] |-> !zp_conflict);

  // Checksum: an independent sum of each k-step's E2 operands (masked rows
  // and columns zero), accumulated per tile, must equal the expected sum the
  // unit queues for that tile (tiles in order).
  logic [31:0] ref_acc_reg;
  logic [31:0] ref_now;
  logic [31:0] ref_queue[$];
  always_comb begin
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    sa = 0;
    sb = 0;
    for (int r = 0; r < ROWS; r++) begin
      if (cs_av[r]) sa += 32'($signed(cs_a[r*9+:9]));
    end
    for (int c = 0; c < COLS; c++) begin
      if (cs_bv[c]) sb += 32'($signed(cs_b[c*9+:9]));
    end
    ref_now = (cs_first ? 32'd0 : ref_acc_reg) + 32'(sa * sb);
  end

  always_ff @(posedge clk) begin
    if (rst || abort_req) begin
      ref_queue.delete();
    end else begin
      if (cs_kv) begin
        ref_acc_reg <= ref_now;
        if (cs_last) ref_queue.push_back(ref_now);
      end
      if (cs_push && ref_queue.size() != 0) begin
        void'(ref_queue.pop_front());
      end
    end
  end

  a_cs_expected :
  assert property (cs_push && !abort_req |-> ref_queue.size() != 0 && cs_push_sum == ref_queue[0]);

  a_cs_room :
  assert property (cs_push |-> cs_room);

  a_cs_drained_has_expected :
  assert property (dr_sum_valid && !abort_req |-> cs_exp_valid);

  a_cs_one_pending :
  assert property (!(cs_err_valid && cs_pend));

  // Bank credits: at most two, never returned beyond two, a tile starts
  // only with one.
  a_credit_bound :
  assert property (credit_cnt <= 2'd2);

  a_credit_return :
  assert property (credit_ret && !abort_req |-> credit_cnt < 2'd2);

  a_tile_start_credit :
  assert property (tile_start |-> credit_cnt != 2'd0);

  // Tiles alternate banks from bank 0 after reset or abort.
  logic exp_bank_reg;
  always_ff @(posedge clk) begin
    if (rst || abort_req) begin
      exp_bank_reg <= 1'b0;
    end else if (k_valid0 && k_first0) begin
      exp_bank_reg <= ~exp_bank_reg;
    end
  end

  a_bank_alternates :
  assert property (k_valid0 && k_first0 && !abort_req |-> k_bank0 == exp_bank_reg);

  // Column head mask. States of nh_opseq_tile (WAIT, WALK, SKIP hold a
  // column block of the running command).
  localparam logic [2:0] TL_WAIT = 3'd1;
  localparam logic [2:0] TL_WALK = 3'd2;
  localparam logic [2:0] TL_SKIP = 3'd4;
  logic tl_in_block;
  assign tl_in_block = (tl_state == TL_WAIT) || (tl_state == TL_WALK) || (tl_state == TL_SKIP);

  // The mask of the column walk holds no bit of a head h with h*HEAD_N >= N.
  logic nmask_cols_ok;
  always_comb begin
    nmask_cols_ok = 1'b1;
    for (int h = 0; h < 16; h++) begin
      if (nmask[h] && (32'(h) * 32'(head_n) >= 32'(dim_n))) nmask_cols_ok = 1'b0;
    end
  end

  a_nmask_has_columns :
  assert property (in_run && hm_n |-> nmask_cols_ok);

  a_block_below_n :
  assert property (in_run && tl_in_block |-> tl_n0 < dim_n);

  a_walk_kept_head :
  assert property (in_run && hm_n && !zero_rows && (tl_state == TL_WALK) |->
                   tl_head[4] || nmask[tl_head[3:0]]);

  // A command without output rows (COUNT 0, a poisoned header, HM_N with no
  // kept head that has columns) has tiles of no column only and reads
  // nothing of A, B or the zero points.
  a_no_cols_tile :
  assert property (in_run && t_valid |-> ((t_cols == '0) == zero_rows));

  a_no_cols_entry :
  assert property (in_run && zero_rows && ti_push |-> ti_push_cols == '0);

  a_no_cols_no_read :
  assert property (in_run && zero_rows |-> (opa_req_valid == '0) && (opb_req_valid == '0));

  c_no_cols_hm_n :
  cover property (in_run && zero_rows && hm_n && t_valid);

  // Early end of a command (BF16 record check).
  a_early_end_event :
  assert property (run_derr && !abort_req |=> flt_valid && (flt_src == `NH_FLT_DESC));

  a_drop_quiet :
  assert property (drop |-> (opa_req_valid == '0) && (opb_req_valid == '0) && !tile_start &&
                   !tile_end && !ti_push);

  a_drop_then_derr :
  assert property (drop && !rd_outstanding && !abort_req |=> in_derr || abort_req);

  c_early_end :
  cover property (run_derr);

endmodule

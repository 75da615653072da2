// nh_cmdproc_chk: concurrent assertions of the command processor, bound to
// nh_cmdproc. Engine issue ports (one offer at a time), memory port (one
// read and one write outstanding, 4 KiB rule, record write shape),
// abort_req protocol, fault
// event sources, and the scoreboard's one-hot picks, queue occupancy and
// completion ports. A valid may fall without ready only in the cycle
// abort_req rises (the abort cancels a pending request); no request is
// offered while abort_req is high. Ring 0 priority: no ring 1 JOB_BEGIN
// is picked while no job is active and ring 0 has work, and a requeue
// flushes only entries that have not been picked. ATTN reservation: no
// entry is picked while a picked, uncompleted entry whose resource mask
// meets its own is an ATTN or while it is an ATTN itself. Semaphores: an
// entry with a static error status never waits and its pick decrements
// nothing, nor does an entry outside a job, which finds no job active when
// it reaches the issue stage. A wait that can never be satisfied: the head entry is failed
// only after the queue was full with nothing in flight (no offer, no engine
// completion, no entry picked and not completed, no own read or write, no
// abort) for DL_CYCLES cycles, only while it still waits, never beside a
// command in the issue stage, and it then completes with DESC_ERR and a
// DESC event; no other entry completes without a pick. Covers: picks on
// consecutive cycles (one command per cycle), a requeue and that failure.
`include "nh_defs.vh"

module nh_cmdproc_chk #(
    parameter integer AXI_DATA_W = 256,
    parameter [`NH_ENG_NUM-1:0] ENG_PRESENT = 9'h13F
) (
    input logic                                   clk,
    input logic                                   rst,
    // Engine issue ports
    input logic [                `NH_ENG_NUM-2:0] cmd_valid,
    input logic [                `NH_ENG_NUM-2:0] cmd_ready,
    input logic [(`NH_ENG_NUM-1)*`NH_DESC_W-1:0] cmd_desc,
    input logic [            (`NH_ENG_NUM-1)*4-1:0] cmd_tag,
    input logic                                   abort_req,
    input logic [                `NH_ENG_NUM-2:0] quiesced,
    // Memory port
    input logic                                   cp_rd_valid,
    input logic                                   cp_rd_ready,
    input logic [             `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    input logic [                            7:0] cp_rd_len,
    input logic                                   cp_rd_data_valid,
    input logic                                   cp_rd_data_last,
    input logic                                   cp_wr_valid,
    input logic                                   cp_wr_ready,
    input logic [             `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    input logic [                            7:0] cp_wr_len,
    input logic                                   cp_wr_resp_valid,
    // Fault event port and status
    input logic                                   flt_valid,
    input logic [                  `NH_FLT_W-1:0] flt_src,
    input logic                                   cp_aborting,
    input logic                                   cp_irq_done,
    // Scoreboard internals
    input logic [                           15:0] pick_oh,
    input logic [                           15:0] cpl_oh,
    input logic                                   wr_valid,
    input logic [                           15:0] q_valid,
    input logic [                           15:0] q_spec,
    input logic [                            3:0] wr_slot,
    input logic [                            4:0] q_room,
    input logic                                   lcpl_valid,
    input logic                                   jcpl_valid,
    input logic                                   flush,
    // Ring 0 priority at the job boundary
    input logic [                           15:0] q_picked,
    input logic [                           15:0] q_ring,
    input logic [                           15:0] q_is_jb,
    input logic                                   hold_r1,
    input logic                                   requeue,
    input logic                                   job_active,
    // ATTN reservation: completed entries, ATTN entries, resource masks
    input logic [                           15:0] q_done,
    input logic [                           15:0] q_attn,
    input logic [                `NH_ENG_NUM-2:0] q_res           [16],
    input logic [                  `NH_ENG_W-1:0] q_eng           [16],
    // Semaphores: static status and WAIT_EN of the entries, decrement
    input logic [                   `NH_ST_W-1:0] q_st            [16],
    input logic [                           15:0] q_wait_en,
    input logic                                   sem_dec,
    // Written descriptor outside a job (fetch), its WAIT_EN; issue stage slot
    input logic                                   wr_outside,
    input logic                                   wr_wait_en,
    input logic [                            3:0] s2_slot,
    // Wait that can never be satisfied
    input logic                                   dl_valid,
    input logic [                            3:0] q_head,
    input logic                                   s2_valid,
    input logic                                   r2_valid,
    input logic                                   aborting,
    input logic                                   abort_start,
    input logic [                `NH_ENG_NUM-2:0] cpl_valid,
    input logic [                            3:0] lcpl_slot,
    input logic [                   `NH_ST_W-1:0] lcpl_status
);

  localparam integer NE = `NH_ENG_NUM - 1;
  localparam integer DW = `NH_DESC_W;
  localparam integer BYTES = AXI_DATA_W / 8;

  // The properties hold from the first reset on: before it, the design
  // holds random initial values.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // -------------------------------------------------------------------
  // Engine issue ports: valid and payload stable until ready, withdrawn
  // only by an abort; no command offered while abort_req is held.
  // -------------------------------------------------------------------
  // One shared offer register: at most one engine is offered a command at
  // a time, and every present port shows the same descriptor and tag.
  a_cmd_onehot :
  assert property ($onehot0(cmd_valid));

  genvar e;
  generate
    for (e = 0; e < NE; e = e + 1) begin : g_eng
      a_cmd_stable :
      assert property ((cmd_valid[e] && !cmd_ready[e]) |=> (abort_req || (cmd_valid[e] && $stable(
          cmd_desc[e*DW+:DW]
      ) && $stable(
          cmd_tag[e*4+:4]
      ))));
      a_cmd_abort :
      assert property (abort_req |-> !cmd_valid[e]);
      if (!ENG_PRESENT[e]) begin : g_absent
        a_cmd_absent :
        assert property (!cmd_valid[e]);
      end
    end
  endgenerate

  // -------------------------------------------------------------------
  // Memory port
  // -------------------------------------------------------------------
  a_rd_stable :
  assert property ((cp_rd_valid && !cp_rd_ready) |=> (abort_req || (cp_rd_valid && $stable(
      cp_rd_addr
  ) && $stable(
      cp_rd_len
  ))));
  a_wr_stable :
  assert property ((cp_wr_valid && !cp_wr_ready) |=> (abort_req || (cp_wr_valid && $stable(
      cp_wr_addr
  ) && $stable(
      cp_wr_len
  ))));
  a_rd_abort :
  assert property (abort_req |-> !cp_rd_valid);
  a_wr_abort :
  assert property (abort_req |-> !cp_wr_valid);
  a_rd_4k :
  assert property (cp_rd_valid |->
      (int'(cp_rd_addr[11:0]) + (int'(cp_rd_len) + 1) * BYTES) <= 4096);
  a_rd_align :
  assert property (cp_rd_valid |-> cp_rd_addr[$clog2(BYTES)-1:0] == '0);
  a_wr_align :
  assert property (cp_wr_valid |-> cp_wr_addr[$clog2(BYTES)-1:0] == '0);
  a_wr_len :
  assert property (cp_wr_valid |-> cp_wr_len == ((AXI_DATA_W == 64) ? 8'd1 : 8'd0));

  // At most one read and one write outstanding
  logic rd_out;
  logic wr_out;
  always_ff @(posedge clk) begin
    if (rst) begin
      rd_out <= 1'b0;
      wr_out <= 1'b0;
    end else begin
      // An abort ends with every engine quiesced, the DMA's command
      // processor port included: nothing is outstanding after it.
      if (cp_rd_valid && cp_rd_ready) rd_out <= 1'b1;
      else if ((cp_rd_data_valid && cp_rd_data_last) || $fell(abort_req)) rd_out <= 1'b0;
      if (cp_wr_valid && cp_wr_ready) wr_out <= 1'b1;
      else if (cp_wr_resp_valid || $fell(abort_req)) wr_out <= 1'b0;
    end
  end
  a_rd_one :
  assert property (rd_out |-> !cp_rd_valid);
  a_wr_one :
  assert property (wr_out |-> !cp_wr_valid);

  // -------------------------------------------------------------------
  // Abort: abort_req falls only after every present engine was quiesced.
  // -------------------------------------------------------------------
  wire all_q = &(quiesced | ~ENG_PRESENT[NE-1:0]);
  a_abort_fall :
  assert property ($fell(abort_req) |-> $past(all_q, 2));
  a_abort_status :
  assert property (abort_req |-> ##1 cp_aborting);

  // -------------------------------------------------------------------
  // Fault events: only the command processor's sources
  // -------------------------------------------------------------------
  a_flt_src :
  assert property (flt_valid |-> (flt_src == `NH_FLT_CMDQ_PARITY || flt_src == `NH_FLT_DESC ||
      flt_src == `NH_FLT_FETCH || flt_src == `NH_FLT_CPL_WRITE ||
      flt_src == `NH_FLT_DEADLINE || flt_src == `NH_FLT_QUIESCE ||
      flt_src == `NH_FLT_SW_ABORT));

  // -------------------------------------------------------------------
  // Scoreboard
  // -------------------------------------------------------------------
  a_pick_onehot :
  assert property ($onehot0(pick_oh));
  a_pick_valid :
  assert property ((pick_oh & ~q_valid) == 16'd0);
  a_cpl_valid :
  assert property ((cpl_oh & ~q_valid) == 16'd0);
  a_wr_free :
  assert property (wr_valid |-> !q_valid[wr_slot] && !q_spec[wr_slot]);
  a_room :
  assert property (q_room <= 5'd16);
  a_local_cpl :
  assert property (!(lcpl_valid && jcpl_valid));
  a_flush_idle :
  assert property (flush |-> !cp_rd_valid && !cp_wr_valid);

  // -------------------------------------------------------------------
  // Ring 0 priority at the job boundary
  // -------------------------------------------------------------------
  a_r1_hold :
  assert property (hold_r1 |-> (pick_oh & q_ring & q_is_jb) == 16'd0);
  a_r1_hold_no_job :
  assert property (hold_r1 |-> !job_active);
  a_requeue_unpicked :
  assert property (requeue |-> (q_valid & q_picked) == 16'd0 && pick_oh == 16'd0);
  a_requeue_boundary :
  assert property (requeue |-> !job_active && !cp_aborting);

  // -------------------------------------------------------------------
  // ATTN reservation: a pick never overlaps an issued, uncompleted entry
  // that shares a reserved engine with it when either is an ATTN.
  // -------------------------------------------------------------------
  logic resv_clash;
  logic attn_running;
  always_comb begin
    resv_clash = 1'b0;
    attn_running = 1'b0;
    for (int i = 0; i < 16; i++) begin
      attn_running |= q_valid[i] && q_attn[i] && q_picked[i] && !q_done[i];
      for (int j = 0; j < 16; j++) begin
        if (i != j && pick_oh[i] && q_valid[j] && q_picked[j] && !q_done[j] &&
            (q_attn[i] || q_attn[j]) && ((q_res[i] & q_res[j]) != '0)) begin
          resv_clash = 1'b1;
        end
      end
    end
  end
  a_attn_reservation :
  assert property (!resv_clash);

  // Importance tables: an ATTN and a SELECT-class command (SELECT,
  // IMP_CLEAR, IMP_STORE, IMP_LOAD, IMP_ADD) are never in flight together,
  // whichever is older.
  logic imp_clash;
  always_comb begin
    imp_clash = 1'b0;
    for (int i = 0; i < 16; i++) begin
      for (int j = 0; j < 16; j++) begin
        if (i != j && pick_oh[i] && q_valid[j] && q_picked[j] && !q_done[j] &&
            ((q_attn[i] && q_eng[j] == `NH_ENG_SELECT) ||
             (q_attn[j] && q_eng[i] == `NH_ENG_SELECT))) begin
          imp_clash = 1'b1;
        end
      end
    end
  end
  a_attn_after_select :
  assert property (!imp_clash);

  // -------------------------------------------------------------------
  // Semaphores of entries with a static error status
  // -------------------------------------------------------------------
  logic [15:0] q_st_err;
  always_comb begin
    for (int i = 0; i < 16; i++) q_st_err[i] = (q_st[i] != `NH_ST_OK);
  end
  a_static_no_wait :
  assert property ((q_valid & q_st_err & q_wait_en) == 16'd0);
  a_static_no_take :
  assert property (sem_dec |-> (pick_oh & q_st_err) == 16'd0);

  // Entries written outside a job (the checker's copy of the fetch's flag
  // per slot): they never wait and take no semaphore, and when one reaches
  // the issue stage no job is active, so the job check fails it.
  logic [15:0] q_outside;
  always_ff @(posedge clk) begin
    if (rst) q_outside <= 16'd0;
    else if (wr_valid) q_outside[wr_slot] <= wr_outside;
  end
  a_outside_no_wait :
  assert property ((q_valid & q_outside & q_wait_en) == 16'd0);
  a_outside_no_take :
  assert property (sem_dec |-> (pick_oh & q_outside) == 16'd0);
  a_outside_no_job :
  assert property (s2_valid && q_outside[s2_slot] && !aborting |-> !job_active);

  // -------------------------------------------------------------------
  // Wait that can never be satisfied
  // -------------------------------------------------------------------
  // The scheduler's cycle count; the checker counts its own consecutive
  // cycles of a full queue with nothing in flight.
  localparam int DL_CYCLES = 16;
  logic dl_quiet;
  int   dl_quiet_cnt;
  assign dl_quiet = (q_valid == 16'hFFFF) && ((q_picked & ~q_done) == 16'd0) &&
      (pick_oh == 16'd0) && (cmd_valid == '0) && (cpl_valid == '0) && !s2_valid && !r2_valid &&
      !cp_rd_valid && !rd_out && !cp_wr_valid && !wr_out && !aborting && !abort_req;
  always_ff @(posedge clk) begin
    if (rst) dl_quiet_cnt <= 0;
    else if (!dl_quiet) dl_quiet_cnt <= 0;
    else if (dl_quiet_cnt < DL_CYCLES + 8) dl_quiet_cnt <= dl_quiet_cnt + 1;
  end
  a_dl_quiet :
  assert property (dl_valid |-> dl_quiet && dl_quiet_cnt >= DL_CYCLES);
  a_dl_head_waits :
  assert property (dl_valid |-> q_wait_en[q_head] && !q_picked[q_head] && !q_done[q_head]);
  a_dl_alone :
  assert property (dl_valid |-> !s2_valid && !r2_valid && !lcpl_valid && !jcpl_valid);
  a_dl_completes :
  assert property ((dl_valid && !aborting && !abort_start) |=> lcpl_valid && lcpl_slot == $past(
      q_head
  ) && lcpl_status == `NH_ST_DESC_ERR);
  a_dl_event :
  assert property ((dl_valid && !aborting && !abort_start) |-> ##3 (flt_valid &&
      flt_src == `NH_FLT_DESC));
  a_cpl_unpicked :
  assert property ((cpl_oh & ~q_picked) != 16'd0 |-> $past(
      dl_valid
  ) && cpl_oh == (16'd1 << $past(
      q_head
  )));

  // Coverage of the main scenarios
  c_attn_running :
  cover property (attn_running && pick_oh != 16'd0);
  c_abort :
  cover property ($fell(abort_req));
  c_irq :
  cover property (cp_irq_done);
  c_two_cpl :
  cover property ($countones(cpl_oh) >= 2);
  c_pick_back_to_back :
  cover property ((pick_oh != 16'd0) && $past(pick_oh != 16'd0));
  c_requeue :
  cover property (requeue);
  c_deadlock :
  cover property (dl_valid);
  c_outside_wait_en :
  cover property (wr_valid && wr_outside && wr_wait_en);

endmodule

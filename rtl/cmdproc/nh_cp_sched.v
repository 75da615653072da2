// nh_cp_sched: scoreboard of the 16-entry command queue.
// Per entry: issue state (written, committed, picked, completed), decoded
// attributes and two dependency rows. dep_cpl[i][j]: entry i waits until the
// older entry j completes (barriers, FENCE flag, keep-list slots, SELECT after
// ATTN, VEC after FTAB_LOAD, the ATTN reservation of ARRAY, VECTOR and its DMA
// channels in both directions); dep_iss[i][j]: entry i waits until the older
// entry j of the same engine is picked (in order per engine). Rows are built
// in the write stage and columns clear on pick and completion, so no search
// over older entries happens at pick time. Pick (1 cycle): the oldest ready
// entry from the head (engine free, semaphore above zero if any, rows empty)
// loads the issue stage registers (s2_*) and decrements its semaphore.
// Completions: engine cpl pulses (registered at the unit input) find the
// oldest picked entry of their engine (C1) and mark it completed with its
// semaphore signal (C2); local completions (CTRL, errors, JOB_END) enter at
// C2. The head retires one completed entry per cycle. While hold_r1 no ring 1
// JOB_BEGIN is picked; held at the head it is requeued. A wait that can never
// be satisfied (all entries valid, none in flight or eligible, DL_CYCLES
// cycles) sends the head to the issue stage's error completion (dl_valid)
// without a pick. Latency: write to pick 1 cycle; pick to cmd_valid 2 cycles;
// engine cpl to dependent pick 3.
`include "nh_defs.vh"

module nh_cp_sched #(
    parameter [`NH_ENG_NUM-1:0] ENG_PRESENT = 9'h13F
) (
    // Clock and reset
    input  wire                         clk,
    input  wire                         rst,
    // Queue write stage (from the fetch)
    input  wire                         wr_valid,
    input  wire [                  1:0] wr_k,
    input  wire [       `NH_DESC_W-1:0] wr_desc,
    input  wire                         wr_ring,
    input  wire [                 15:0] wr_idx,
    input  wire                         wr_outside,
    // The written descriptor is a JOB_BEGIN without a static error (to the
    // fetch, same cycle: only such a JOB_BEGIN starts a job)
    output wire                         wr_jb_ok,
    input  wire                         commit_valid,
    input  wire                         commit_ok,
    input  wire [                  2:0] commit_n,
    output wire [                  3:0] wr_slot,
    // Queue status
    output wire [                  4:0] q_room,
    output wire                         q_empty,
    output wire                         jobend_pending,
    output wire                         retire_idle,
    // Retirement
    output wire                         retire_valid,
    output wire                         retire_ring,
    output wire [                  3:0] retire_slot,
    // Pick control
    input  wire                         issue_en,
    input  wire                         boundary_ok,
    input  wire [      `NH_ENG_NUM-1:0] eng_free,
    input  wire                         flush,
    input  wire                         aborting,
    input  wire                         fetch_idle,
    // Ring 0 priority at the job boundary
    input  wire                         hold_r1,
    input  wire                         requeue,
    output wire                         q_head_r1,
    // Issue stage registers
    output wire                         s2_valid,
    output wire [                  3:0] s2_slot,
    output wire [                 15:0] s2_oh,
    output wire [        `NH_ENG_W-1:0] s2_eng,
    output wire [         `NH_ST_W-1:0] s2_st,
    output wire                         s2_is_jb,
    output wire                         s2_is_je,
    output wire                         s2_ring,
    output wire [                 15:0] s2_idx,
    // Head entry whose wait can never be satisfied: completed by the issue
    // stage with DESC_ERR, without a pick (pulse)
    output wire                         dl_valid,
    output wire [                  3:0] dl_slot,
    output wire                         dl_ring,
    output wire [                 15:0] dl_idx,
    // Engine completions (registered at the unit input)
    input  wire [    `NH_ENG_NUM-2:0] cpl_valid,
    input  wire [(`NH_ENG_NUM-1)*8-1:0] cpl_status,
    // Local completions: issue stage and JOB_END (never in the same cycle)
    input  wire                         lcpl_valid,
    input  wire [                  3:0] lcpl_slot,
    input  wire [         `NH_ST_W-1:0] lcpl_status,
    input  wire                         jcpl_valid,
    input  wire [                  3:0] jcpl_slot,
    input  wire [         `NH_ST_W-1:0] jcpl_status,
    // Semaphores
    input  wire                         sem_clear,
    output wire                         ovf_valid,
    output wire [                 15:0] ovf_mask,
    // Job status: first nonzero command status of this cycle
    output wire                         st_valid,
    output wire [         `NH_ST_W-1:0] st_code
);

  localparam integer N = 16;  // queue entries
  localparam [4:0] Q_ENTRIES = N[4:0];
  localparam integer NE = `NH_ENG_NUM - 1;  // engines with an issue port
  localparam integer NP = NE + 1;  // completion ports: engines + local
  // Consecutive cycles of the registered deadlock condition before the head
  // entry is failed. Longer than an engine's fault event takes to come back
  // as flt_abort after its completion, so that an abort already on its way
  // comes first.
  localparam integer DL_CYCLES = 16;
  localparam integer DL_CNT_W = 4;
  localparam integer DL_LAST_CNT = DL_CYCLES - 1;
  localparam [DL_CNT_W-1:0] DL_LAST = DL_LAST_CNT[DL_CNT_W-1:0];

  generate
    if (DL_CYCLES < 2 || DL_CYCLES > (1 << DL_CNT_W)) begin : g_bad_dl
      $fatal(1, "nh_cp_sched: DL_CYCLES must be 2..2**DL_CNT_W");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Decode of the descriptor in the write stage
  // ---------------------------------------------------------------------
  wire [`NH_ENG_W-1:0] d_eng;
  wire d_is_jb;
  wire d_is_je;
  wire d_barrier;
  wire d_fence;
  wire d_kl_rd;
  wire d_kl_wr;
  wire [3:0] d_kl_slot;
  wire d_attn;
  wire d_selcls;
  wire d_vec;
  wire d_ftab;
  wire [NE-1:0] d_res;
  wire d_wait_en;
  wire [3:0] d_wait_sem;
  wire d_sig_en;
  wire [3:0] d_sig_sem;
  wire [`NH_ST_W-1:0] d_st;

  nh_cp_decode #(
      .ENG_PRESENT(ENG_PRESENT)
  ) u_decode (
      .desc     (wr_desc),
      .outside  (wr_outside),
      .eng      (d_eng),
      .is_jb    (d_is_jb),
      .is_je    (d_is_je),
      .barrier  (d_barrier),
      .fence    (d_fence),
      .kl_rd    (d_kl_rd),
      .kl_wr    (d_kl_wr),
      .kl_slot  (d_kl_slot),
      .is_attn  (d_attn),
      .is_selcls(d_selcls),
      .is_vec   (d_vec),
      .is_ftab  (d_ftab),
      .res_mask (d_res),
      .wait_en  (d_wait_en),
      .wait_sem (d_wait_sem),
      .sig_en   (d_sig_en),
      .sig_sem  (d_sig_sem),
      .st_static(d_st)
  );

  assign wr_jb_ok = d_is_jb & (d_st == `NH_ST_OK);

  // ---------------------------------------------------------------------
  // Entry state and attributes
  // ---------------------------------------------------------------------
  reg [4:0] head_reg;
  reg [4:0] head_next;
  reg [4:0] tail_reg;
  reg [4:0] tail_next;
  reg [N-1:0] valid_reg;  // committed
  reg [N-1:0] valid_next;
  reg [N-1:0] spec_reg;  // written by the current burst, not committed
  reg [N-1:0] spec_next;
  reg [N-1:0] picked_reg;
  reg [N-1:0] picked_next;
  reg [N-1:0] done_reg;
  reg [N-1:0] done_next;
  reg [N-1:0] dep_cpl_reg[0:N-1];
  reg [N-1:0] dep_iss_reg[0:N-1];
  // Entry attributes (datapath registers, loaded when the entry is written)
  wire [`NH_ENG_W-1:0] ent_eng_reg[0:N-1];
  wire [N-1:0] ent_is_jb_reg;
  wire [N-1:0] ent_is_je_reg;
  wire [N-1:0] ent_barrier_reg;
  wire [N-1:0] ent_kl_rd_reg;
  wire [N-1:0] ent_kl_wr_reg;
  wire [3:0] ent_kl_slot_reg[0:N-1];
  wire [N-1:0] ent_attn_reg;
  wire [N-1:0] ent_ftab_reg;
  wire [NE-1:0] ent_res_reg[0:N-1];
  wire [N-1:0] ent_wait_en_reg;
  wire [3:0] ent_wait_sem_reg[0:N-1];
  wire [N-1:0] ent_sig_en_reg;
  wire [3:0] ent_sig_sem_reg[0:N-1];
  wire [`NH_ST_W-1:0] ent_st_reg[0:N-1];
  wire [N-1:0] ent_ring_reg;
  wire [15:0] ent_idx_reg[0:N-1];

  wire [3:0] head_slot = head_reg[3:0];
  assign wr_slot = tail_reg[3:0] + {2'b00, wr_k};
  wire [N-1:0] wr_oh = {{(N - 1) {1'b0}}, wr_valid} << wr_slot;

  // Column clears of this cycle: entries picked and entries completed.
  wire [N-1:0] pick_oh;
  wire [N-1:0] cpl_oh;

  // ---------------------------------------------------------------------
  // Dependency rows of the entry being written
  // ---------------------------------------------------------------------
  reg [N-1:0] new_dep_cpl;
  reg [N-1:0] new_dep_iss;
  integer j;
  always @* begin
    for (j = 0; j < N; j = j + 1) begin
      new_dep_cpl[j] = (valid_reg[j] | spec_reg[j]) & ~done_reg[j] & ~cpl_oh[j] & (
          ent_barrier_reg[j] | d_fence |
          (d_kl_rd & ent_kl_wr_reg[j] & (ent_kl_slot_reg[j] == d_kl_slot)) |
          (d_kl_wr & (ent_kl_rd_reg[j] | ent_kl_wr_reg[j]) & (ent_kl_slot_reg[j] == d_kl_slot)) |
          (d_selcls & ent_attn_reg[j]) | (d_vec & ent_ftab_reg[j]) |
          (d_attn & (ent_eng_reg[j] == `NH_ENG_SELECT)) |
          ((d_attn | ent_attn_reg[j]) & (|(ent_res_reg[j] & d_res))));
      new_dep_iss[j] = (valid_reg[j] | spec_reg[j]) & ~picked_reg[j] & ~pick_oh[j] &
          ~done_reg[j] & ~cpl_oh[j] & (ent_eng_reg[j] == d_eng);
    end
  end

  // Rows: the written row is loaded, every row loses the cleared columns.
  // An in-order column also clears at completion: the head entry of a wait
  // that can never be satisfied completes without a pick.
  genvar gi;
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_rows
      always @(posedge clk) begin
        if (wr_oh[gi]) begin
          dep_cpl_reg[gi] <= new_dep_cpl;
          dep_iss_reg[gi] <= new_dep_iss;
        end else begin
          dep_cpl_reg[gi] <= dep_cpl_reg[gi] & ~cpl_oh;
          dep_iss_reg[gi] <= dep_iss_reg[gi] & ~pick_oh & ~cpl_oh;
        end
      end
      // Attributes: loaded only when the entry is written, on a clock gated
      // by the entry's write select (no hold multiplexer).
      wire ent_gclk;

      nh_clock_gate u_cg (
          .clk    (clk),
          .en     (wr_oh[gi]),
          .test_en(1'b0),
          .gclk   (ent_gclk)
      );

      reg [`NH_ENG_W-1:0] att_eng_reg;
      reg [3:0] att_kl_slot_reg;
      reg [3:0] att_wait_sem_reg;
      reg [3:0] att_sig_sem_reg;
      reg [`NH_ST_W-1:0] att_st_reg;
      reg [15:0] att_idx_reg;
      reg [NE-1:0] att_res_reg;
      // Flags: JOB_BEGIN, JOB_END, barrier, keep-list read and write, ATTN,
      // FTAB_LOAD, WAIT_EN, SIG_EN, ring
      reg [9:0] att_flags_reg;

      always @(posedge ent_gclk) begin
        att_eng_reg <= d_eng;
        att_flags_reg <= {d_is_jb, d_is_je, d_barrier, d_kl_rd, d_kl_wr,  //
                          d_attn, d_ftab, d_wait_en, d_sig_en, wr_ring};
        att_kl_slot_reg <= d_kl_slot;
        att_wait_sem_reg <= d_wait_sem;
        att_sig_sem_reg <= d_sig_sem;
        att_st_reg <= d_st;
        att_idx_reg <= wr_idx;
        att_res_reg <= d_res;
      end

      assign ent_eng_reg[gi] = att_eng_reg;
      assign ent_kl_slot_reg[gi] = att_kl_slot_reg;
      assign ent_wait_sem_reg[gi] = att_wait_sem_reg;
      assign ent_sig_sem_reg[gi] = att_sig_sem_reg;
      assign ent_st_reg[gi] = att_st_reg;
      assign ent_idx_reg[gi] = att_idx_reg;
      assign ent_res_reg[gi] = att_res_reg;
      assign ent_is_jb_reg[gi] = att_flags_reg[9];
      assign ent_is_je_reg[gi] = att_flags_reg[8];
      assign ent_barrier_reg[gi] = att_flags_reg[7];
      assign ent_kl_rd_reg[gi] = att_flags_reg[6];
      assign ent_kl_wr_reg[gi] = att_flags_reg[5];
      assign ent_attn_reg[gi] = att_flags_reg[4];
      assign ent_ftab_reg[gi] = att_flags_reg[3];
      assign ent_wait_en_reg[gi] = att_flags_reg[2];
      assign ent_sig_en_reg[gi] = att_flags_reg[1];
      assign ent_ring_reg[gi] = att_flags_reg[0];
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Pick: oldest ready entry from the head
  // ---------------------------------------------------------------------
  wire [N-1:0] sem_nz;
  // Eligible: nothing but the engine, the fault answer window and the
  // job boundary holds the entry back (the deadlock detector's term).
  reg [N-1:0] elig;
  reg [N-1:0] ready;
  // Ring 0 priority: a ring 1 JOB_BEGIN waits while hold_r1. Entries younger
  // than a JOB_BEGIN wait for it (barrier), so a held JOB_BEGIN at the head
  // leaves every entry of the queue unpicked for the requeue.
  wire head_r1_jb = valid_reg[head_slot] & ent_ring_reg[head_slot] & ent_is_jb_reg[head_slot] &
      ~picked_reg[head_slot];
  wire pick_en = issue_en & ~requeue;
  integer i;
  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      elig[i] = valid_reg[i] & ~picked_reg[i] & ~done_reg[i] &
          ~(|dep_cpl_reg[i]) & ~(|dep_iss_reg[i]) &
          (~ent_wait_en_reg[i] | sem_nz[ent_wait_sem_reg[i]]);
      ready[i] = pick_en & elig[i] & eng_free[ent_eng_reg[i]] &
          (~ent_is_jb_reg[i] | boundary_ok) & ~(hold_r1 & ent_ring_reg[i] & ent_is_jb_reg[i]);
    end
  end

  // First set bit at or after the head, cyclically (one-hot).
  function automatic [N-1:0] oldest;
    input [N-1:0] req;
    input [3:0] hd;
    reg [N-1:0] hi;
    reg [N-1:0] sel;
    begin
      hi = req & ~((16'd1 << hd) - 16'd1);
      sel = (|hi) ? hi : req;
      oldest = sel & (~sel + 16'd1);
    end
  endfunction

  function automatic [3:0] enc16;
    input [N-1:0] oh;
    integer b;
    begin
      enc16 = 4'd0;
      for (b = 0; b < N; b = b + 1) if (oh[b]) enc16 = enc16 | b[3:0];
    end
  endfunction

  assign pick_oh = oldest(ready, head_slot);
  wire pick_any = |pick_oh;
  wire [3:0] pick_slot = enc16(pick_oh);

  // Issue stage registers
  reg s2_valid_reg;
  reg [3:0] s2_slot_reg;
  reg [N-1:0] s2_oh_reg;
  reg [`NH_ENG_W-1:0] s2_eng_reg;
  reg [`NH_ST_W-1:0] s2_st_reg;
  reg s2_is_jb_reg;
  reg s2_is_je_reg;
  reg s2_ring_reg;
  reg [15:0] s2_idx_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= pick_any;
    end
  end

  always @(posedge clk) begin
    if (pick_any) begin
      s2_slot_reg <= pick_slot;
      s2_oh_reg <= pick_oh;
      s2_eng_reg <= ent_eng_reg[pick_slot];
      s2_st_reg <= ent_st_reg[pick_slot];
      s2_is_jb_reg <= ent_is_jb_reg[pick_slot];
      s2_is_je_reg <= ent_is_je_reg[pick_slot];
      s2_ring_reg <= ent_ring_reg[pick_slot];
      s2_idx_reg <= ent_idx_reg[pick_slot];
    end
  end

  // ---------------------------------------------------------------------
  // Completions: C1 finds the entry, C2 applies it
  // ---------------------------------------------------------------------
  reg [N-1:0] c2_oh_reg[0:NE-1];
  reg [NE-1:0] c2_vld_reg;
  reg [`NH_ST_W-1:0] c2_st_reg[0:NE-1];
  reg [N-1:0] c2_pend;

  integer e;
  always @* begin
    c2_pend = {N{1'b0}};
    for (e = 0; e < NE; e = e + 1) if (c2_vld_reg[e]) c2_pend = c2_pend | c2_oh_reg[e];
  end

  generate
    for (gi = 0; gi < NE; gi = gi + 1) begin : g_c1
      reg [N-1:0] cand;
      integer q;
      always @* begin
        for (q = 0; q < N; q = q + 1)
        cand[q] = picked_reg[q] & ~done_reg[q] & ~c2_pend[q] & (ent_eng_reg[q] == gi);
      end
      always @(posedge clk) begin
        if (rst || flush) begin
          c2_vld_reg[gi] <= 1'b0;
        end else begin
          c2_vld_reg[gi] <= cpl_valid[gi] & ~aborting;
        end
      end
      always @(posedge clk) begin
        if (cpl_valid[gi]) begin
          c2_oh_reg[gi] <= oldest(cand, head_slot);
          c2_st_reg[gi] <= cpl_status[gi*8+:8];
        end
      end
    end
  endgenerate

  // C2 ports: NE engines and one local port
  wire loc_vld = (lcpl_valid | jcpl_valid) & ~aborting;
  wire [3:0] loc_slot = lcpl_valid ? lcpl_slot : jcpl_slot;
  wire [`NH_ST_W-1:0] loc_st = lcpl_valid ? lcpl_status : jcpl_status;
  wire [N-1:0] loc_oh = {{(N - 1) {1'b0}}, loc_vld} << loc_slot;

  reg [N-1:0] p_oh[0:NP-1];
  reg [NP-1:0] p_vld;
  reg [`NH_ST_W-1:0] p_st[0:NP-1];
  reg [NP-1:0] p_sig_en;
  reg [4*NP-1:0] p_sig_sem;
  reg [N-1:0] cpl_oh_r;
  integer p;
  integer ii;
  always @* begin
    for (p = 0; p < NE; p = p + 1) begin
      p_oh[p] = c2_oh_reg[p];
      p_vld[p] = c2_vld_reg[p] & ~aborting & (|c2_oh_reg[p]);
      p_st[p] = c2_st_reg[p];
    end
    p_oh[NE] = loc_oh;
    p_vld[NE] = loc_vld;
    p_st[NE] = loc_st;
    cpl_oh_r = {N{1'b0}};
    for (p = 0; p < NP; p = p + 1) begin
      p_sig_en[p] = 1'b0;
      p_sig_sem[4*p+:4] = 4'd0;
      for (ii = 0; ii < N; ii = ii + 1) begin
        if (p_oh[p][ii]) begin
          p_sig_en[p] = p_sig_en[p] | ent_sig_en_reg[ii];
          p_sig_sem[4*p+:4] = p_sig_sem[4*p+:4] | ent_sig_sem_reg[ii];
        end
      end
      p_sig_en[p] = p_sig_en[p] & p_vld[p];
      if (p_vld[p]) begin
        cpl_oh_r = cpl_oh_r | p_oh[p];
      end
    end
  end
  assign cpl_oh = cpl_oh_r;

  // First nonzero status of this cycle (lowest port first)
  reg st_vld_r;
  reg [`NH_ST_W-1:0] st_code_r;
  integer ps;
  always @* begin
    st_vld_r = 1'b0;
    st_code_r = `NH_ST_OK;
    for (ps = NP - 1; ps >= 0; ps = ps - 1) begin
      if (p_vld[ps] && p_st[ps] != `NH_ST_OK) begin
        st_vld_r = 1'b1;
        st_code_r = p_st[ps];
      end
    end
    if (ovf_valid && !st_vld_r) begin
      st_vld_r = 1'b1;
      st_code_r = `NH_ST_DESC_ERR;
    end
  end
  assign st_valid = st_vld_r;
  assign st_code = st_code_r;

  // ---------------------------------------------------------------------
  // Semaphores
  // ---------------------------------------------------------------------
  nh_cp_sem #(
      .PORTS(NP)
  ) u_sem (
      .clk      (clk),
      .rst      (rst),
      .clear    (sem_clear | flush),
      .dec_valid(pick_any & ent_wait_en_reg[pick_slot]),
      .dec_sem  (ent_wait_sem_reg[pick_slot]),
      .inc_valid(p_sig_en),
      .inc_sem  (p_sig_sem),
      .nz       (sem_nz),
      .ovf_valid(ovf_valid),
      .ovf_mask (ovf_mask)
  );

  // ---------------------------------------------------------------------
  // Wait that can never be satisfied
  // ---------------------------------------------------------------------
  // Entries retire in queue order, so an entry waiting on a semaphore at
  // the head holds all 16 entries once the queue is full, and the fetch
  // cannot bring a younger signalling command. With every entry valid, no
  // entry in flight (picked and not completed: issue stage, parked, offered,
  // at an engine, in a completion stage, a JOB_END's record write), the
  // fetch idle and no entry eligible, nothing can change a semaphore (only
  // a completion increments, a pick decrements, a JOB_BEGIN's issue or the
  // flush clears) or free an entry: the state stays so until an abort. The
  // reductions are registered (one cycle behind the state); the counter
  // restarts while an abort runs and while the unit's fault event port is
  // not quiet, so the head's DESC event never meets an older event's answer
  // window. The head then waits (it has no older entry, so no dependency).
  reg dl_full_reg;
  reg dl_busy_reg;
  reg dl_elig_reg;
  reg dl_head_reg;
  reg dl_fetch_idle_reg;
  reg [DL_CNT_W-1:0] dl_cnt_reg;
  reg [DL_CNT_W-1:0] dl_cnt_next;
  reg dl_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      dl_full_reg <= 1'b0;
      dl_busy_reg <= 1'b0;
      dl_elig_reg <= 1'b0;
      dl_head_reg <= 1'b0;
      dl_fetch_idle_reg <= 1'b0;
    end else begin
      dl_full_reg <= &valid_reg;
      dl_busy_reg <= |(picked_reg & ~done_reg);
      dl_elig_reg <= |elig;
      dl_head_reg <= ent_wait_en_reg[head_slot] & ~picked_reg[head_slot] & ~done_reg[head_slot];
      dl_fetch_idle_reg <= fetch_idle;
    end
  end

  wire dl_hold = dl_full_reg & ~dl_busy_reg & ~dl_elig_reg & dl_head_reg & dl_fetch_idle_reg &
      boundary_ok & ~aborting & ~dl_valid_reg;
  wire dl_fire = dl_hold & (dl_cnt_reg == DL_LAST);

  always @* begin
    dl_cnt_next = {DL_CNT_W{1'b0}};
    if (dl_hold && !dl_fire) begin
      dl_cnt_next = dl_cnt_reg + {{(DL_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      dl_cnt_reg <= {DL_CNT_W{1'b0}};
      dl_valid_reg <= 1'b0;
    end else begin
      dl_cnt_reg <= dl_cnt_next;
      dl_valid_reg <= dl_fire;
    end
  end

  // The head does not move while the condition holds (nothing retires).
  assign dl_valid = dl_valid_reg;
  assign dl_slot = head_slot;
  assign dl_ring = ent_ring_reg[head_slot];
  assign dl_idx = ent_idx_reg[head_slot];

  // ---------------------------------------------------------------------
  // Retirement, commit, pointers
  // ---------------------------------------------------------------------
  wire head_done = valid_reg[head_slot] & done_reg[head_slot];
  wire [N-1:0] ret_oh = {{(N - 1) {1'b0}}, head_done} << head_slot;

  always @* begin
    valid_next = valid_reg & ~ret_oh;
    spec_next = spec_reg | wr_oh;
    picked_next = (picked_reg | pick_oh) & ~ret_oh & ~wr_oh;
    done_next = (done_reg | cpl_oh) & ~ret_oh & ~wr_oh;
    head_next = head_reg + {4'd0, head_done};
    tail_next = tail_reg;
    if (commit_valid) begin
      if (commit_ok) begin
        valid_next = valid_next | spec_reg | wr_oh;
        tail_next = tail_reg + {2'b00, commit_n};
      end
      spec_next = {N{1'b0}};
    end
    if (flush || requeue) begin
      valid_next = {N{1'b0}};
      spec_next = {N{1'b0}};
      picked_next = {N{1'b0}};
      done_next = {N{1'b0}};
      head_next = 5'd0;
      tail_next = 5'd0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= 5'd0;
      tail_reg <= 5'd0;
      valid_reg <= {N{1'b0}};
      spec_reg <= {N{1'b0}};
      picked_reg <= {N{1'b0}};
      done_reg <= {N{1'b0}};
    end else begin
      head_reg <= head_next;
      tail_reg <= tail_next;
      valid_reg <= valid_next;
      spec_reg <= spec_next;
      picked_reg <= picked_next;
      done_reg <= done_next;
    end
  end

  wire [4:0] q_count = tail_reg - head_reg;
  assign q_room = Q_ENTRIES - q_count;
  assign q_empty = (q_count == 5'd0) && (spec_reg == {N{1'b0}});
  assign jobend_pending = |(valid_reg & ent_is_je_reg & ~done_reg);
  assign retire_idle = ~head_done;
  // Requeue condition: the head is an unpicked ring 1 JOB_BEGIN, so nothing
  // of the queue has reached the issue stage or an engine.
  assign q_head_r1 = head_r1_jb;
  assign retire_valid = head_done;
  assign retire_ring = ent_ring_reg[head_slot];
  assign retire_slot = head_slot;

  assign s2_valid = s2_valid_reg;
  assign s2_slot = s2_slot_reg;
  assign s2_oh = s2_oh_reg;
  assign s2_eng = s2_eng_reg;
  assign s2_st = s2_st_reg;
  assign s2_is_jb = s2_is_jb_reg;
  assign s2_is_je = s2_is_je_reg;
  assign s2_ring = s2_ring_reg;
  assign s2_idx = s2_idx_reg;

endmodule

// nh_cp_issue: issue stage and the shared engine offer register of the
// command processor. In the cycle after a pick (or a retry) it reads the
// entry from the queue, checks its parity and its job (JOB_BEGIN only with
// no job active, every other descriptor only inside the job with a matching
// job id), and then offers an engine command through the one offer register
// (cmd_desc and cmd_tag of every port show it; cmd_valid of its engine is
// high), executes a CTRL command (NOP, FENCE, JOB_BEGIN complete here;
// JOB_END goes to the job controller), or completes it with its error
// status and a DESC event. A parity mismatch raises CMDQ_PARITY and the abort.
// A head entry whose wait can never be satisfied (dl_valid, never picked)
// completes here with DESC_ERR and a DESC event, without issue.
// An engine command is offered only when its engine shows cmd_ready in the
// issue stage, the offer register is free and no fault event of the unit is
// in its answer window; otherwise it is parked (its slot per engine) and
// re-read from the queue when the engine is ready.
// Latency: pick to cmd_valid 2 cycles; every output is registered.
// Handshakes: cmd_valid/cmd_ready per engine, valid held until ready; an
// abort withdraws the offer and drops the parked commands.
`include "nh_defs.vh"

module nh_cp_issue #(
    parameter [`NH_ENG_NUM-1:0] ENG_PRESENT = 9'h13F
) (
    // Clock and reset
    input  wire                              clk,
    input  wire                              rst,
    // Issue stage registers (from the scheduler)
    input  wire                              s2_valid,
    input  wire [                       3:0] s2_slot,
    input  wire [                      15:0] s2_oh,
    input  wire [             `NH_ENG_W-1:0] s2_eng,
    input  wire [              `NH_ST_W-1:0] s2_st,
    input  wire                              s2_is_jb,
    input  wire                              s2_is_je,
    input  wire                              s2_ring,
    input  wire [                      15:0] s2_idx,
    // Head entry of a wait that can never be satisfied (from the scheduler;
    // never in the same cycle as a pick in the stage or a retry)
    input  wire                              dl_valid,
    input  wire [                       3:0] dl_slot,
    input  wire                              dl_ring,
    input  wire [                      15:0] dl_idx,
    // Queue read port (one-hot slot select from a register)
    output wire [                      15:0] rd_oh,
    input  wire [            `NH_DESC_W-1:0] rd_desc,
    input  wire                              rd_par_err,
    // Job state
    input  wire                              job_active,
    input  wire [                       7:0] job_id,
    input  wire                              aborting,
    input  wire                              abort_start,
    // No command processor fault event pending or in its answer window
    input  wire                              boundary_ok,
    // Engine issue ports
    output wire [         `NH_ENG_NUM-2:0] cmd_valid,
    input  wire [         `NH_ENG_NUM-2:0] cmd_ready,
    output wire [(`NH_ENG_NUM-1)*`NH_DESC_W-1:0] cmd_desc,
    output wire [     (`NH_ENG_NUM-1)*4-1:0] cmd_tag,
    output wire [           `NH_ENG_NUM-1:0] eng_free,
    // A parked command re-enters the issue stage: no pick in this cycle
    output wire                              retry_take,
    // Local completion (to the scheduler)
    output wire                              lcpl_valid,
    output wire [                       3:0] lcpl_slot,
    output wire [              `NH_ST_W-1:0] lcpl_status,
    output wire                              sem_clear,
    // Job markers (to the job controller)
    output wire                              jb_valid,
    output wire [                       7:0] jb_id,
    output wire [                      31:0] jb_deadline,
    output wire                              jb_ring,
    output wire                              je_valid,
    output wire [                       3:0] je_slot,
    output wire [        `NH_AXI_ADDR_W-1:0] je_addr,
    output wire                              je_irq,
    output wire                              je_err,
    // Parity abort request and fault event (to the job controller and the
    // fault event port)
    output wire                              par_abort,
    output wire                              par_ring,
    output wire                              ev_valid,
    output wire [             `NH_FLT_W-1:0] ev_src,
    output wire [                       7:0] ev_job,
    output wire                              ev_ring,
    output wire [                      15:0] ev_idx
);

  localparam integer NE = `NH_ENG_NUM - 1;
  localparam integer DW = `NH_DESC_W;
  localparam integer N = 16;  // queue entries

  generate
    if (!ENG_PRESENT[`NH_ENG_CTRL]) begin : g_bad_ctrl
      $fatal(1, "nh_cp_issue: ENG_PRESENT must include NH_ENG_CTRL");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Issue stage input: a new pick (s2_*) or a parked command (r2_*)
  // ---------------------------------------------------------------------
  // The two never meet: a retry takes the cycle in which the scheduler
  // would pick (retry_take blocks the pick), so the stage after it holds
  // only the retry.
  reg r2_vld_reg;
  reg [3:0] r2_slot_reg;
  reg [N-1:0] r2_oh_reg;
  reg [`NH_ENG_W-1:0] r2_eng_reg;
  reg r2_ring_reg;
  reg [15:0] r2_idx_reg;

  wire m_valid = s2_valid | r2_vld_reg;
  wire [3:0] m_slot = r2_vld_reg ? r2_slot_reg : s2_slot;
  wire [`NH_ENG_W-1:0] m_eng = r2_vld_reg ? r2_eng_reg : s2_eng;
  wire [`NH_ST_W-1:0] m_st = r2_vld_reg ? `NH_ST_OK : s2_st;
  wire m_is_jb = ~r2_vld_reg & s2_is_jb;
  wire m_is_je = ~r2_vld_reg & s2_is_je;
  wire m_ring = r2_vld_reg ? r2_ring_reg : s2_ring;
  wire [15:0] m_idx = r2_vld_reg ? r2_idx_reg : s2_idx;

  // The deadlock completion reads the head entry: the event's job is the
  // entry's JOB field.
  wire [N-1:0] dl_oh = {{(N - 1) {1'b0}}, 1'b1} << dl_slot;
  assign rd_oh = r2_vld_reg ? r2_oh_reg : (dl_valid ? dl_oh : s2_oh);

  // ---------------------------------------------------------------------
  // Issue decision
  // ---------------------------------------------------------------------
  wire [7:0] d_job = rd_desc[`NH_HDR_JOB];
  wire go = m_valid & ~aborting;
  wire job_ok = m_is_jb ? ~job_active : (job_active & (d_job == job_id));
  wire [`NH_ST_W-1:0] st = (m_st != `NH_ST_OK) ? m_st :
      (job_ok ? `NH_ST_OK : `NH_ST_DESC_ERR);
  wire is_ctrl = (m_eng == `NH_ENG_CTRL);

  wire par_hit = go & rd_par_err;
  wire ok_go = go & ~rd_par_err;
  wire err_go = ok_go & (st != `NH_ST_OK);
  wire err_je = err_go & m_is_je & job_active;
  wire good = ok_go & (st == `NH_ST_OK);
  wire jb_go = good & is_ctrl & m_is_jb;
  wire je_go = (good & is_ctrl & m_is_je) | err_je;
  wire lcpl_go = (err_go & ~err_je) | (good & is_ctrl & ~m_is_je);
  wire eng_go = good & ~is_ctrl;
  // An abort that starts in this cycle wins: its flush removes the entry.
  wire dl_go = dl_valid & ~aborting & ~abort_start;

  // ---------------------------------------------------------------------
  // Registered stage outputs
  // ---------------------------------------------------------------------
  reg lcpl_vld_reg;
  reg [3:0] lcpl_slot_reg;
  reg [`NH_ST_W-1:0] lcpl_st_reg;
  reg sem_clr_reg;
  reg jb_vld_reg;
  reg [7:0] jb_id_reg;
  reg [31:0] jb_dl_reg;
  reg jb_ring_reg;
  reg je_vld_reg;
  reg [3:0] je_slot_reg;
  reg [`NH_AXI_ADDR_W-1:0] je_addr_reg;
  reg je_irq_reg;
  reg je_err_reg;
  reg par_reg;
  reg par_ring_reg;
  reg ev_vld_reg;
  reg [`NH_FLT_W-1:0] ev_src_reg;
  reg [7:0] ev_job_reg;
  reg ev_ring_reg;
  reg [15:0] ev_idx_reg;

  always @(posedge clk) begin
    if (rst) begin
      lcpl_vld_reg <= 1'b0;
      sem_clr_reg <= 1'b0;
      jb_vld_reg <= 1'b0;
      je_vld_reg <= 1'b0;
      par_reg <= 1'b0;
      ev_vld_reg <= 1'b0;
    end else begin
      lcpl_vld_reg <= lcpl_go | dl_go;
      sem_clr_reg <= jb_go;
      jb_vld_reg <= jb_go;
      je_vld_reg <= je_go;
      par_reg <= par_hit;
      ev_vld_reg <= par_hit | err_go | dl_go;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      lcpl_slot_reg <= m_slot;
      lcpl_st_reg <= st;
      jb_id_reg <= d_job;
      jb_dl_reg <= rd_desc[`NH_DW(`NH_JB_DEADLINE_WORD)];
      jb_ring_reg <= m_ring;
      je_slot_reg <= m_slot;
      je_addr_reg <= {
        rd_desc[`NH_JE_REC_HI_WORD*32+:`NH_AXI_ADDR_W-32], rd_desc[`NH_DW(`NH_JE_REC_LO_WORD)]
      };
      je_irq_reg <= rd_desc[`NH_HDR_IRQ_EN];
      je_err_reg <= (st != `NH_ST_OK);
      par_ring_reg <= m_ring;
      ev_src_reg <= rd_par_err ? `NH_FLT_CMDQ_PARITY : `NH_FLT_DESC;
      ev_job_reg <= job_active ? job_id : d_job;
      ev_ring_reg <= m_ring;
      ev_idx_reg <= m_idx;
    end else if (dl_go) begin
      lcpl_slot_reg <= dl_slot;
      lcpl_st_reg <= `NH_ST_DESC_ERR;
      ev_src_reg <= `NH_FLT_DESC;
      ev_job_reg <= job_active ? job_id : d_job;
      ev_ring_reg <= dl_ring;
      ev_idx_reg <= dl_idx;
    end
  end

  // ---------------------------------------------------------------------
  // Shared offer register
  // ---------------------------------------------------------------------
  // One descriptor register serves every engine port; cmd_vld_reg has at
  // most one bit set. An engine command is loaded only when its engine
  // shows cmd_ready in this cycle and the register is free (empty, or its
  // offer is taken in this cycle). Engines hold cmd_ready high until they
  // take a command (interfaces page), so the offer is taken in its first
  // cycle; an engine that drops cmd_ready on its own keeps the offer held,
  // as the handshake requires, until it takes it.
  reg [NE-1:0] cmd_vld_reg;
  reg [NE-1:0] cmd_vld_next;
  reg [DW-1:0] o_desc_reg;
  reg [3:0] o_tag_reg;

  wire [NE-1:0] m_eng_oh = {{(NE - 1) {1'b0}}, 1'b1} << m_eng;
  wire o_taken = |(cmd_vld_reg & cmd_ready);
  wire o_free = ~(|cmd_vld_reg) | o_taken;
  wire m_eng_ready = |(m_eng_oh & cmd_ready & ENG_PRESENT[NE-1:0]);
  // No offer while a fault event of the command processor is pending or in
  // the fault manager's answer window: a command younger than a descriptor
  // error of abort severity then never reaches an engine before the abort.
  wire o_open = o_free & boundary_ok;
  wire o_load = eng_go & m_eng_ready & o_open & ~abort_start;
  wire park = eng_go & ~(m_eng_ready & o_open) & ~abort_start;

  always @* begin
    cmd_vld_next = cmd_vld_reg & ~cmd_ready;
    if (o_load) begin
      cmd_vld_next = m_eng_oh;
    end
    // Withdrawn in the cycle abort_req rises: no command is offered while
    // abort_req is high.
    if (aborting || abort_start) begin
      cmd_vld_next = {NE{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      cmd_vld_reg <= {NE{1'b0}};
    end else begin
      cmd_vld_reg <= cmd_vld_next;
    end
  end

  // The offer register keeps a hold multiplexer rather than a clock gate:
  // o_load depends on cmd_ready and on this cycle's parity check, so as a
  // gate enable it would reach the gate's latch after the latch opens at the
  // falling edge and borrow time; as a flop enable it is an ordinary path.
  always @(posedge clk) begin
    if (o_load) begin
      o_desc_reg <= rd_desc;
      o_tag_reg <= m_slot;
    end
  end

  // ---------------------------------------------------------------------
  // Parked commands: one per engine, re-read from the queue
  // ---------------------------------------------------------------------
  // A parked command has been picked (its semaphore taken, its in-order
  // dependencies released) and stays in its queue entry, which retires
  // only after completion. While one is parked no other command of that
  // engine is picked, so engine order holds. It re-enters the issue stage
  // when its engine shows cmd_ready and the offer register is free; the
  // stage then checks its parity and job again (neither can change while
  // it waits: the entry is not rewritten and a JOB_END waits for it).
  reg [NE-1:0] pk_vld_reg;
  reg [NE-1:0] pk_vld_next;
  reg [3:0] pk_slot_reg[0:NE-1];
  reg [NE-1:0] pk_ring_reg;
  reg [15:0] pk_idx_reg[0:NE-1];

  wire [NE-1:0] s2_eng_oh = {{(NE - 1) {1'b0}}, s2_valid} << s2_eng;
  wire [NE-1:0] take_cand = pk_vld_reg & cmd_ready & ~s2_eng_oh &
      {NE{o_open & ~aborting & ~abort_start}};
  wire [NE-1:0] take_oh = take_cand & (~take_cand + {{(NE - 1) {1'b0}}, 1'b1});
  reg [`NH_ENG_W-1:0] take_eng;
  reg [3:0] take_slot;
  reg take_ring;
  reg [15:0] take_idx;
  integer k;

  always @* begin
    take_eng = {`NH_ENG_W{1'b0}};
    take_slot = 4'd0;
    take_ring = 1'b0;
    take_idx = 16'd0;
    for (k = 0; k < NE; k = k + 1) begin
      if (take_oh[k]) begin
        take_eng = take_eng | k[`NH_ENG_W-1:0];
        take_slot = take_slot | pk_slot_reg[k];
        take_ring = take_ring | pk_ring_reg[k];
        take_idx = take_idx | pk_idx_reg[k];
      end
    end
  end

  assign retry_take = |take_cand;

  always @* begin
    pk_vld_next = pk_vld_reg & ~take_oh;
    if (park) begin
      pk_vld_next = pk_vld_next | m_eng_oh;
    end
    if (aborting || abort_start) begin
      pk_vld_next = {NE{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pk_vld_reg <= {NE{1'b0}};
      r2_vld_reg <= 1'b0;
    end else begin
      pk_vld_reg <= pk_vld_next;
      r2_vld_reg <= retry_take;
    end
  end

  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_park
      always @(posedge clk) begin
        if (park && m_eng_oh[g]) begin
          pk_slot_reg[g] <= m_slot;
          pk_ring_reg[g] <= m_ring;
          pk_idx_reg[g] <= m_idx;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (retry_take) begin
      r2_slot_reg <= take_slot;
      r2_oh_reg <= {{(N - 1) {1'b0}}, 1'b1} << take_slot;
      r2_eng_reg <= take_eng;
      r2_ring_reg <= take_ring;
      r2_idx_reg <= take_idx;
    end
  end

  // ---------------------------------------------------------------------
  // Engine ports
  // ---------------------------------------------------------------------
  wire [NE-1:0] r2_eng_oh = {{(NE - 1) {1'b0}}, r2_vld_reg} << r2_eng_reg;

  generate
    for (g = 0; g < NE; g = g + 1) begin : g_eng
      if (ENG_PRESENT[g]) begin : g_present
        assign cmd_valid[g] = cmd_vld_reg[g];
        assign cmd_desc[g*DW+:DW] = o_desc_reg;
        assign cmd_tag[g*4+:4] = o_tag_reg;
        // Free for a pick: the engine is ready and has no command in the
        // issue stage or parked. A pick in the cycle the engine takes its
        // offer reaches the issue stage when cmd_ready shows whether the
        // engine has room for it.
        assign eng_free[g] = cmd_ready[g] & boundary_ok & ~s2_eng_oh[g] & ~r2_eng_oh[g] &
            ~pk_vld_reg[g];
      end else begin : g_absent
        wire unused_r2 = r2_eng_oh[g];
        assign cmd_valid[g] = 1'b0;
        assign cmd_desc[g*DW+:DW] = {DW{1'b0}};
        assign cmd_tag[g*4+:4] = 4'd0;
        assign eng_free[g] = 1'b0;
      end
    end
  endgenerate
  assign eng_free[`NH_ENG_CTRL] = 1'b1;

  assign lcpl_valid = lcpl_vld_reg;
  assign lcpl_slot = lcpl_slot_reg;
  assign lcpl_status = lcpl_st_reg;
  assign sem_clear = sem_clr_reg;
  assign jb_valid = jb_vld_reg;
  assign jb_id = jb_id_reg;
  assign jb_deadline = jb_dl_reg;
  assign jb_ring = jb_ring_reg;
  assign je_valid = je_vld_reg;
  assign je_slot = je_slot_reg;
  assign je_addr = je_addr_reg;
  assign je_irq = je_irq_reg;
  assign je_err = je_err_reg;
  assign par_abort = par_reg;
  assign par_ring = par_ring_reg;
  assign ev_valid = ev_vld_reg;
  assign ev_src = ev_src_reg;
  assign ev_job = ev_job_reg;
  assign ev_ring = ev_ring_reg;
  assign ev_idx = ev_idx_reg;

endmodule

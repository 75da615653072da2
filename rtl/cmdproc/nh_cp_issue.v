// nh_cp_issue: issue stage and engine issue registers of the command
// processor. In the cycle after a pick it reads the picked entry from the
// queue, checks its parity and its job (JOB_BEGIN only with no job active,
// every other descriptor only inside the job with a matching job id), and
// then either loads the engine's issue register (cmd_valid, cmd_desc,
// cmd_tag), executes a CTRL command (NOP, FENCE, JOB_BEGIN complete here;
// JOB_END goes to the job controller), or completes the command with its
// error status and a DESC fault event. A parity mismatch issues nothing,
// raises a CMDQ_PARITY event and requests the abort.
// Latency: pick to cmd_valid 2 cycles; every output is registered.
// Handshake: cmd_valid/cmd_ready per engine; an issue register is loaded
// only when empty (eng_free at pick time guarantees it); an abort clears
// the issue registers (engines hold cmd_ready low while abort_req is high).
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
    input  wire [             `NH_ENG_W-1:0] s2_eng,
    input  wire [              `NH_ST_W-1:0] s2_st,
    input  wire                              s2_is_jb,
    input  wire                              s2_is_je,
    input  wire                              s2_ring,
    input  wire [                      15:0] s2_idx,
    // Queue read port
    input  wire [            `NH_DESC_W-1:0] rd_desc,
    input  wire                              rd_par_err,
    // Job state
    input  wire                              job_active,
    input  wire [                       7:0] job_id,
    input  wire                              aborting,
    input  wire                              abort_start,
    // Engine issue ports
    output wire [         `NH_ENG_NUM-2:0] cmd_valid,
    input  wire [         `NH_ENG_NUM-2:0] cmd_ready,
    output wire [(`NH_ENG_NUM-1)*`NH_DESC_W-1:0] cmd_desc,
    output wire [     (`NH_ENG_NUM-1)*4-1:0] cmd_tag,
    output wire [           `NH_ENG_NUM-1:0] eng_free,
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

  generate
    if (!ENG_PRESENT[`NH_ENG_CTRL]) begin : g_bad_ctrl
      $fatal(1, "nh_cp_issue: ENG_PRESENT must include NH_ENG_CTRL");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Issue decision
  // ---------------------------------------------------------------------
  wire [7:0] d_job = rd_desc[`NH_HDR_JOB];
  wire go = s2_valid & ~aborting;
  wire job_ok = s2_is_jb ? ~job_active : (job_active & (d_job == job_id));
  wire [`NH_ST_W-1:0] st = (s2_st != `NH_ST_OK) ? s2_st :
      (job_ok ? `NH_ST_OK : `NH_ST_DESC_ERR);
  wire is_ctrl = (s2_eng == `NH_ENG_CTRL);

  wire par_hit = go & rd_par_err;
  wire ok_go = go & ~rd_par_err;
  wire err_go = ok_go & (st != `NH_ST_OK);
  wire err_je = err_go & s2_is_je & job_active;
  wire good = ok_go & (st == `NH_ST_OK);
  wire jb_go = good & is_ctrl & s2_is_jb;
  wire je_go = (good & is_ctrl & s2_is_je) | err_je;
  wire lcpl_go = (err_go & ~err_je) | (good & is_ctrl & ~s2_is_je);
  wire eng_go = good & ~is_ctrl;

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
      lcpl_vld_reg <= lcpl_go;
      sem_clr_reg <= jb_go;
      jb_vld_reg <= jb_go;
      je_vld_reg <= je_go;
      par_reg <= par_hit;
      ev_vld_reg <= par_hit | err_go;
    end
  end

  always @(posedge clk) begin
    if (go) begin
      lcpl_slot_reg <= s2_slot;
      lcpl_st_reg <= st;
      jb_id_reg <= d_job;
      jb_dl_reg <= rd_desc[`NH_DW(`NH_JB_DEADLINE_WORD)];
      jb_ring_reg <= s2_ring;
      je_slot_reg <= s2_slot;
      je_addr_reg <= {
        rd_desc[`NH_JE_REC_HI_WORD*32+:`NH_AXI_ADDR_W-32], rd_desc[`NH_DW(`NH_JE_REC_LO_WORD)]
      };
      je_irq_reg <= rd_desc[`NH_HDR_IRQ_EN];
      je_err_reg <= (st != `NH_ST_OK);
      par_ring_reg <= s2_ring;
      ev_src_reg <= rd_par_err ? `NH_FLT_CMDQ_PARITY : `NH_FLT_DESC;
      ev_job_reg <= job_active ? job_id : d_job;
      ev_ring_reg <= s2_ring;
      ev_idx_reg <= s2_idx;
    end
  end

  // ---------------------------------------------------------------------
  // Engine issue registers
  // ---------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_eng
      if (ENG_PRESENT[g]) begin : g_present
        reg vld_reg;
        reg vld_next;
        reg [DW-1:0] desc_reg;
        reg [3:0] tag_reg;
        wire load = eng_go & (s2_eng == g);
        always @* begin
          vld_next = vld_reg;
          if (cmd_ready[g]) begin
            vld_next = 1'b0;
          end
          if (load) begin
            vld_next = 1'b1;
          end
          // Withdrawn in the cycle abort_req rises: no command is offered
          // while abort_req is high.
          if (aborting || abort_start) begin
            vld_next = 1'b0;
          end
        end
        always @(posedge clk) begin
          if (rst) begin
            vld_reg <= 1'b0;
          end else begin
            vld_reg <= vld_next;
          end
        end
        always @(posedge clk) begin
          if (load) begin
            desc_reg <= rd_desc;
            tag_reg <= s2_slot;
          end
        end
        assign cmd_valid[g] = vld_reg;
        assign cmd_desc[g*DW+:DW] = desc_reg;
        assign cmd_tag[g*4+:4] = tag_reg;
        // Free for a pick now: no issue stage load pending for this engine
        // and the register is empty or handed over in this cycle.
        assign eng_free[g] = ~(s2_valid & (s2_eng == g)) & (~vld_reg | cmd_ready[g]);
      end else begin : g_absent
        wire unused_ready = cmd_ready[g];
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

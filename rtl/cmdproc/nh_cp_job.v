// nh_cp_job: job controller of the command processor.
// Job state (active, id, ring, first nonzero command status), the 64-bit
// cycle counter from JOB_BEGIN issue, the deadline down-counter, JOB_END
// (HOLD for the boundary window, 16-byte completion record through cp_wr_*,
// B response, completion, cp_irq_done at the JOB_END's retirement; once
// the record write is accepted the job completes and a software abort waits
// for its end) and the abort sequence: IDLE -> DRAIN (abort_req high until
// every present engine is quiesced, retirement is idle and the own read and
// write are answered, or dropped unissued by the DMA; the quiesce timer
// runs against quiesce_limit, expiry is a QUIESCE fault and HALT) -> FLUSH
// (one cycle: abort_req low, queue, semaphores and rings flushed) -> GUARD
// (at least FLT_ABORT_WINDOW cycles and until the own fault events are out,
// so a late flt_abort cannot hit the next job) -> IDLE, or HALT when
// flt_fatal is high.
// Latency: abort_req rises the cycle after the cause (abort_start); with
// je_valid in cycle t, cp_wr_valid rises at t + FLT_ABORT_WINDOW + 2 at the
// earliest; jcpl_valid two cycles after the B response; irq_done the cycle
// after the JOB_END retires.
// Handshake: cp_wr_valid/cp_wr_ready (withdrawn only when an abort starts);
// cp_wr_resp_valid is a pulse. Outputs registered.
`include "nh_defs.vh"

module nh_cp_job #(
    parameter integer AXI_DATA_W = 256,
    parameter integer FLT_ABORT_WINDOW = 8
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Job markers (from the issue stage)
    input  wire                          jb_valid,
    input  wire [                   7:0] jb_id,
    input  wire [                  31:0] jb_deadline,
    input  wire                          jb_ring,
    input  wire                          je_valid,
    input  wire [                   3:0] je_slot,
    input  wire [    `NH_AXI_ADDR_W-1:0] je_addr,
    input  wire                          je_irq,
    input  wire                          je_err,
    // Command statuses and retirement (from the scheduler)
    input  wire                          st_valid,
    input  wire [          `NH_ST_W-1:0] st_code,
    input  wire                          retire_valid,
    input  wire [                   3:0] retire_slot,
    input  wire                          retire_idle,
    input  wire                          jobend_pending,
    // Abort causes (registered at the unit input)
    input  wire                          sw_abort,
    input  wire                          flt_abort,
    input  wire                          flt_fatal,
    input  wire                          par_abort,
    input  wire                          par_ring,
    input  wire                          fetch_err,
    input  wire                          fetch_err_ring,
    // Quiesce
    input  wire [   `NH_ENG_NUM-2:0] quiesced,
    input  wire                          rd_idle,
    input  wire [                  31:0] quiesce_limit,
    input  wire                          boundary_ok,
    // Job and abort state
    output wire                          job_active,
    output wire [                   7:0] job_id,
    output wire                          aborting,
    output wire                          abort_busy,
    output wire                          abort_start,
    output wire                          halted,
    output wire                          abort_req,
    output wire                          flush,
    output wire                          flush_ring_valid,
    output wire                          flush_ring,
    // JOB_END completion (to the scheduler) and interrupt
    output wire                          jcpl_valid,
    output wire [                   3:0] jcpl_slot,
    output wire [          `NH_ST_W-1:0] jcpl_status,
    output wire                          irq_done,
    // Fault events of the job controller (pulses; job id is job_id)
    output wire                          ev_sw_abort,
    output wire                          ev_deadline,
    output wire                          ev_fetch,
    output wire                          ev_quiesce,
    output wire [                  15:0] ev_quiesce_info,
    output wire                          ev_cpl_write,
    output wire [    `NH_AXI_ADDR_W-1:0] rec_addr,
    output wire                          wr_idle,
    // Memory port, write side (B response registered at the unit input)
    output wire                          cp_wr_valid,
    input  wire                          cp_wr_ready,
    output wire [    `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    output wire [                   7:0] cp_wr_len,
    output wire [      2*AXI_DATA_W-1:0] cp_wr_data,
    output wire [    2*AXI_DATA_W/8-1:0] cp_wr_strb,
    input  wire                          wr_resp_valid,
    input  wire [                   1:0] wr_resp
);

  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer BYTES = AXI_DATA_W / 8;
  // Completion record: REC_B bytes (REC_W bits), all strobes set; in a beat
  // wider than the record it occupies one record-sized lane, so a lane index
  // is shifted by REC_BIT_LOG into a bit offset and by REC_BYTE_LOG into a
  // byte offset.
  localparam integer REC_B = `NH_REC_BYTES;
  localparam integer REC_W = REC_B * 8;
  localparam integer REC_BYTE_LOG = $clog2(REC_B);
  localparam integer REC_BIT_LOG = $clog2(REC_W);
  localparam [REC_B-1:0] REC_STRB = {REC_B{1'b1}};
  localparam integer LANE_LSB = REC_BYTE_LOG;
  localparam integer OFFS_W = (AXI_DATA_W > REC_W) ? $clog2(AXI_DATA_W / REC_W) : 1;
  localparam [7:0] WIN = FLT_ABORT_WINDOW[7:0];
  // Cycles every engine must show quiesced before the flush; after the
  // longer limit an own request that the DMA dropped unissued at the abort
  // (it answers nothing) is given up.
  localparam [3:0] QS_SETTLE = 4'd2;
  localparam [3:0] QS_GIVE_UP = 4'd8;
  // Both counters saturate at all ones.
  localparam [3:0] QS_CNT_MAX = 4'hF;
  localparam [7:0] JE_TMR_MAX = 8'hFF;

  // Abort states
  localparam [2:0] A_IDLE = 3'd0;
  localparam [2:0] A_DRAIN = 3'd1;
  localparam [2:0] A_FLUSH = 3'd2;
  localparam [2:0] A_GUARD = 3'd3;
  localparam [2:0] A_HALT = 3'd4;
  // JOB_END states
  localparam [2:0] JE_IDLE = 3'd0;
  localparam [2:0] JE_HOLD = 3'd1;  // boundary window before the record
  localparam [2:0] JE_REQ = 3'd2;  // cp_wr_valid until accepted
  localparam [2:0] JE_RESP = 3'd3;  // waiting for the B response
  localparam [2:0] JE_WAIT = 3'd4;  // event port quiet before completion

  generate
    if (AXI_DATA_W != 64 && AXI_DATA_W != 128 && AXI_DATA_W != 256 && AXI_DATA_W != 512)
    begin : g_bad_width
      $fatal(1, "nh_cp_job: AXI_DATA_W must be 64, 128, 256 or 512");
    end
    if (FLT_ABORT_WINDOW < 2 || FLT_ABORT_WINDOW > 255) begin : g_bad_window
      $fatal(1, "nh_cp_job: FLT_ABORT_WINDOW must be 2..255");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------
  reg [2:0] ast_reg;
  reg [2:0] ast_next;
  reg abort_req_reg;
  reg abort_req_next;
  reg [31:0] qtmr_reg;
  reg [31:0] qtmr_next;
  reg [3:0] qs_cnt_reg;
  reg [3:0] qs_cnt_next;
  reg fring_vld_reg;
  reg fring_vld_next;
  reg fring_reg;
  reg fring_next;
  reg job_act_reg;
  reg job_act_next;
  reg [7:0] job_id_reg;
  reg job_ring_reg;
  reg [`NH_ST_W-1:0] job_st_reg;
  reg [`NH_ST_W-1:0] job_st_next;
  reg [63:0] cyc_reg;
  reg [63:0] cyc_next;
  reg [31:0] dl_reg;
  reg [31:0] dl_next;
  reg dl_on_reg;
  reg dl_on_next;
  reg [2:0] jst_reg;
  reg [2:0] jst_next;
  reg je_norec_reg;
  reg je_bad_reg;
  reg je_bad_next;
  reg sw_pend_reg;
  reg sw_pend_next;
  reg [3:0] je_slot_reg;
  reg je_irq_reg;
  reg [AW-1:0] je_addr_reg;
  reg [`NH_ST_W-1:0] je_st_reg;
  reg [`NH_ST_W-1:0] je_st_next;
  reg [7:0] je_tmr_reg;
  reg [7:0] je_tmr_next;
  reg wr_vld_reg;
  reg wr_vld_next;
  reg jcpl_reg;
  reg jcpl_next;
  reg irq_pend_reg;
  reg irq_pend_next;
  reg irq_reg;
  reg irq_next;
  reg ev_sw_reg;
  reg ev_dl_reg;
  reg ev_fe_reg;
  reg ev_qs_reg;
  reg ev_cw_reg;
  reg [15:0] ev_qs_info_reg;

  // ---------------------------------------------------------------------
  // Abort causes and the aborted ring
  // ---------------------------------------------------------------------
  wire idle = (ast_reg == A_IDLE);
  wire wr_hs = wr_vld_reg & cp_wr_ready;
  // Once the record write is accepted the job completes: a software abort
  // waits for the job's end, the deadline stops, flt_abort is ignored,
  // unless the record write itself failed.
  wire committed = wr_hs | (jst_reg == JE_RESP) | ((jst_reg == JE_WAIT) & ~je_bad_reg);
  wire sw_req = sw_abort | sw_pend_reg;
  wire t_sw = sw_req & ~committed;
  wire dl_expire = job_act_reg & dl_on_reg & (dl_reg == 32'd1) & ~committed;
  wire t_fetch = fetch_err & (~job_act_reg | ~jobend_pending);
  wire t_flt = flt_abort & job_act_reg & ~committed;
  wire trig = idle & (t_sw | dl_expire | t_flt | par_abort | t_fetch | flt_fatal);

  always @* begin
    sw_pend_next = idle & sw_req & ~trig;
  end

  always @(posedge clk) begin
    if (rst) begin
      sw_pend_reg <= 1'b0;
    end else begin
      sw_pend_reg <= sw_pend_next;
    end
  end

  wire all_quiesced = &quiesced;
  // The DMA's quiesced covers the command processor port: once every engine
  // has been quiesced for QS_GIVE_UP cycles no response is still coming.
  wire drained = retire_idle & (qs_cnt_reg >= QS_SETTLE) &
      ((rd_idle & wr_idle) | (qs_cnt_reg >= QS_GIVE_UP));

  always @* begin
    qs_cnt_next = 4'd0;
    if (ast_reg == A_DRAIN && all_quiesced) begin
      qs_cnt_next = (qs_cnt_reg == QS_CNT_MAX) ? qs_cnt_reg : qs_cnt_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      qs_cnt_reg <= 4'd0;
    end else begin
      qs_cnt_reg <= qs_cnt_next;
    end
  end
  wire q_expire = (quiesce_limit != 32'd0) & (qtmr_reg == quiesce_limit);

  always @* begin
    ast_next = ast_reg;
    abort_req_next = abort_req_reg;
    qtmr_next = qtmr_reg;
    fring_vld_next = fring_vld_reg;
    fring_next = fring_reg;
    case (ast_reg)
      A_IDLE:
      if (trig) begin
        ast_next = A_DRAIN;
        abort_req_next = 1'b1;
        qtmr_next = 32'd0;
        // Without a job: the ring of the failed entry or fetch; a software
        // abort without a job halts no ring.
        fring_vld_next = par_abort | t_fetch;
        fring_next = par_abort ? par_ring : fetch_err_ring;
      end
      A_DRAIN: begin
        qtmr_next = qtmr_reg + 32'd1;
        if (drained) begin
          ast_next = A_FLUSH;
          abort_req_next = 1'b0;
        end else if (q_expire) begin
          ast_next = A_HALT;
        end
      end
      A_FLUSH: begin
        ast_next = A_GUARD;
        qtmr_next = 32'd0;
      end
      // At least FLT_ABORT_WINDOW cycles: engines drop quiesced and late
      // responses settle before anything new starts.
      A_GUARD: begin
        qtmr_next = qtmr_reg + 32'd1;
        if (boundary_ok && qtmr_reg >= {24'd0, WIN}) begin
          ast_next = flt_fatal ? A_HALT : A_IDLE;
        end
      end
      default: ast_next = A_HALT;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      ast_reg <= A_IDLE;
      abort_req_reg <= 1'b0;
      qtmr_reg <= 32'd0;
      fring_vld_reg <= 1'b0;
      fring_reg <= 1'b0;
    end else begin
      ast_reg <= ast_next;
      abort_req_reg <= abort_req_next;
      qtmr_reg <= qtmr_next;
      fring_vld_reg <= fring_vld_next;
      fring_reg <= fring_next;
    end
  end

  // ---------------------------------------------------------------------
  // Job state, status, cycle counter, deadline
  // ---------------------------------------------------------------------
  always @* begin
    job_act_next = job_act_reg;
    job_st_next = job_st_reg;
    if (jb_valid) begin
      job_act_next = 1'b1;
      job_st_next = `NH_ST_OK;
    end
    if (st_valid && job_act_reg && job_st_reg == `NH_ST_OK) begin
      job_st_next = st_code;
    end
    if (jcpl_next || ast_reg == A_FLUSH) begin
      job_act_next = 1'b0;
    end
  end

  always @* begin
    dl_next = dl_reg;
    dl_on_next = dl_on_reg;
    if (jb_valid) begin
      dl_next = jb_deadline;
      dl_on_next = (jb_deadline != 32'd0);
    end else if (job_act_reg && dl_on_reg && idle) begin
      dl_next = dl_reg - 32'd1;
      if (dl_reg == 32'd1) begin
        dl_on_next = 1'b0;
      end
    end
    if (!idle) begin
      dl_on_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      job_act_reg <= 1'b0;
      job_st_reg <= `NH_ST_OK;
      dl_on_reg <= 1'b0;
      dl_reg <= 32'd0;
    end else begin
      job_act_reg <= job_act_next;
      job_st_reg <= job_st_next;
      dl_on_reg <= dl_on_next;
      dl_reg <= dl_next;
    end
  end

  // The job id is visible in STATUS (current or last job): reset to 0 so
  // that it reads 0 before the first job.
  always @(posedge clk) begin
    if (rst) begin
      job_id_reg <= 8'd0;
    end else if (jb_valid) begin
      job_id_reg <= jb_id;
    end
  end

  always @(posedge clk) begin
    if (jb_valid) begin
      job_ring_reg <= jb_ring;
    end
  end

  // Cycle count from JOB_BEGIN issue (datapath counter, loaded at JOB_BEGIN,
  // enabled while the job is active). job_act_reg rises in the cycle after
  // JOB_BEGIN's issue and the record is captured at JOB_END's issue, which
  // requires job_act_reg, so the captured count is the number of cycles from
  // JOB_BEGIN's issue to JOB_END's issue. Outside a job the counter holds and
  // is never read. Two 32-bit halves: the upper half increments when the
  // lower half wraps, so no stage holds more than a 32-bit incrementer.
  wire cyc_lo_max = &cyc_reg[31:0];
  always @* begin
    cyc_next = cyc_reg;
    if (jb_valid) begin
      cyc_next = 64'd0;
    end else if (job_act_reg) begin
      cyc_next[31:0] = cyc_reg[31:0] + 32'd1;
      if (cyc_lo_max) begin
        cyc_next[63:32] = cyc_reg[63:32] + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (jb_valid || job_act_reg) begin
      cyc_reg <= cyc_next;
    end
  end

  // ---------------------------------------------------------------------
  // JOB_END: record write, B response, completion window
  // ---------------------------------------------------------------------
  wire je_start = je_valid & job_act_reg & idle;
  wire resp_err = (wr_resp != `NH_RESP_OKAY);

  always @* begin
    jst_next = jst_reg;
    wr_vld_next = wr_vld_reg;
    je_st_next = je_st_reg;
    je_bad_next = je_bad_reg;
    je_tmr_next = (je_tmr_reg == JE_TMR_MAX) ? je_tmr_reg : je_tmr_reg + 8'd1;
    jcpl_next = 1'b0;
    case (jst_reg)
      JE_IDLE:
      if (je_start) begin
        jst_next = JE_HOLD;
        je_tmr_next = 8'd0;
        je_bad_next = 1'b0;
        je_st_next = je_err ? `NH_ST_DESC_ERR : `NH_ST_OK;
      end
      // Events of the job's commands may still be answered by flt_abort:
      // the record is written only after the window.
      JE_HOLD:
      if (!idle) begin
        jst_next = JE_IDLE;
      end else if (!trig && boundary_ok && je_tmr_reg >= WIN) begin
        if (je_norec_reg) begin
          jst_next = JE_IDLE;
          jcpl_next = 1'b1;
        end else begin
          jst_next = JE_REQ;
          wr_vld_next = 1'b1;
        end
      end
      JE_REQ:
      if (wr_hs) begin
        jst_next = JE_RESP;
        wr_vld_next = 1'b0;
      end else if (!idle || trig) begin
        jst_next = JE_IDLE;
        wr_vld_next = 1'b0;
      end
      JE_RESP:
      if (wr_resp_valid) begin
        jst_next = idle ? JE_WAIT : JE_IDLE;
        if (resp_err) begin
          je_bad_next = 1'b1;
          je_st_next = (wr_resp == `NH_RESP_DECERR) ? `NH_ST_AXI_DECERR : `NH_ST_AXI_SLVERR;
        end
      end
      JE_WAIT:
      if (!idle) begin
        jst_next = JE_IDLE;
      end else if (!trig && boundary_ok) begin
        jst_next = JE_IDLE;
        jcpl_next = 1'b1;
      end
      default: jst_next = JE_IDLE;
    endcase
    // The flush ends any JOB_END sequence (a dropped record write answers
    // nothing).
    if (ast_reg == A_FLUSH) begin
      jst_next = JE_IDLE;
      wr_vld_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      jst_reg <= JE_IDLE;
      wr_vld_reg <= 1'b0;
      jcpl_reg <= 1'b0;
      je_tmr_reg <= 8'd0;
      je_st_reg <= `NH_ST_OK;
      je_bad_reg <= 1'b0;
    end else begin
      jst_reg <= jst_next;
      wr_vld_reg <= wr_vld_next;
      jcpl_reg <= jcpl_next;
      je_tmr_reg <= je_tmr_next;
      je_st_reg <= je_st_next;
      je_bad_reg <= je_bad_next;
    end
  end

  always @(posedge clk) begin
    if (je_start) begin
      je_slot_reg <= je_slot;
      je_irq_reg <= je_irq;
      je_norec_reg <= je_err;
      je_addr_reg <= je_addr;
    end
  end

  // Interrupt: when the completed JOB_END retires
  always @* begin
    irq_pend_next = irq_pend_reg;
    irq_next = 1'b0;
    if (jcpl_next) begin
      irq_pend_next = je_irq_reg;
    end
    if (irq_pend_reg && retire_valid && retire_slot == je_slot_reg) begin
      irq_pend_next = 1'b0;
      irq_next = 1'b1;
    end
    if (ast_reg == A_FLUSH) begin
      irq_pend_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_pend_reg <= 1'b0;
      irq_reg <= 1'b0;
    end else begin
      irq_pend_reg <= irq_pend_next;
      irq_reg <= irq_next;
    end
  end

  // ---------------------------------------------------------------------
  // Completion record: bytes 0..3 job id, 4..7 status, 8..15 cycle count.
  // The write data and strobes are registered when JOB_END starts.
  // ---------------------------------------------------------------------
  wire [REC_W-1:0] rec = {cyc_reg, 24'd0, job_st_reg, 24'd0, job_id_reg};
  wire [AW-1:0] beat_addr = {je_addr_reg[AW-1:$clog2(BYTES)], {($clog2(BYTES)) {1'b0}}};
  // The record address is 16-byte aligned (checked at decode).
  wire unused_addr = ^je_addr_reg[REC_BYTE_LOG-1:0];
  wire [2*AXI_DATA_W-1:0] wdata_calc;
  wire [2*BYTES-1:0] wstrb_calc;
  reg [2*AXI_DATA_W-1:0] wdata_reg;
  reg [2*BYTES-1:0] wstrb_reg;

  generate
    if (AXI_DATA_W == 64) begin : g_rec64
      assign wdata_calc = rec;
      assign wstrb_calc = REC_STRB;
      assign cp_wr_len = 8'd1;
    end else if (AXI_DATA_W == 128) begin : g_rec128
      assign wdata_calc = {{AXI_DATA_W{1'b0}}, rec};
      assign wstrb_calc = {{REC_B{1'b0}}, REC_STRB};
      assign cp_wr_len = 8'd0;
    end else begin : g_rec_lane
      // The record is one record-sized lane of a wider beat.
      wire [OFFS_W-1:0] lane = je_addr[LANE_LSB+:OFFS_W];
      wire [AXI_DATA_W-1:0] beat = {{(AXI_DATA_W - REC_W) {1'b0}}, rec} <<
          {lane, {REC_BIT_LOG{1'b0}}};
      wire [BYTES-1:0] strb = {{(BYTES - REC_B) {1'b0}}, REC_STRB} << {lane, {REC_BYTE_LOG{1'b0}}};
      assign wdata_calc = {{AXI_DATA_W{1'b0}}, beat};
      assign wstrb_calc = {{BYTES{1'b0}}, strb};
      assign cp_wr_len = 8'd0;
    end
  endgenerate

  always @(posedge clk) begin
    if (je_start) begin
      wdata_reg <= wdata_calc;
      wstrb_reg <= wstrb_calc;
    end
  end
  assign cp_wr_data = wdata_reg;
  assign cp_wr_strb = wstrb_reg;

  // ---------------------------------------------------------------------
  // Fault events
  // ---------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      ev_sw_reg <= 1'b0;
      ev_dl_reg <= 1'b0;
      ev_fe_reg <= 1'b0;
      ev_qs_reg <= 1'b0;
      ev_cw_reg <= 1'b0;
    end else begin
      ev_sw_reg <= trig & sw_req;
      ev_dl_reg <= trig & dl_expire;
      ev_fe_reg <= trig & fetch_err;
      ev_qs_reg <= (ast_reg == A_DRAIN) & ~drained & q_expire;
      ev_cw_reg <= (jst_reg == JE_RESP) & wr_resp_valid & resp_err;
    end
  end

  // QUIESCE fault info: bits 7:0 engines not quiesced (NH_ENG_*), bit 8
  // descriptor fetch not idle, bit 9 completion record write outstanding,
  // bit 10 retirement not idle.
  always @(posedge clk) begin
    if (q_expire) begin
      ev_qs_info_reg <= {5'd0, ~retire_idle, ~wr_idle, ~rd_idle, ~quiesced};
    end
  end

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------
  assign job_active = job_act_reg;
  assign job_id = job_id_reg;
  assign aborting = ~idle;
  // Status: the abort sequence runs, or the drain never ended (HALT after a
  // quiesce timer expiry, abort_req still high). HALT after flt_fatal has
  // drained and flushed: the command processor is stopped, not aborting.
  assign abort_busy = ~idle & ~((ast_reg == A_HALT) & ~abort_req_reg);
  assign abort_start = trig;
  assign halted = (ast_reg == A_HALT);
  assign abort_req = abort_req_reg;
  assign flush = (ast_reg == A_FLUSH);
  // The running job's ring is taken at the flush: a JOB_BEGIN that was in
  // the issue stage when the abort started has made its job active by then.
  assign flush_ring_valid = job_act_reg | fring_vld_reg;
  assign flush_ring = job_act_reg ? job_ring_reg : fring_reg;
  assign jcpl_valid = jcpl_reg;
  assign jcpl_slot = je_slot_reg;
  assign jcpl_status = je_st_reg;
  assign irq_done = irq_reg;
  assign ev_sw_abort = ev_sw_reg;
  assign ev_deadline = ev_dl_reg;
  assign ev_fetch = ev_fe_reg;
  assign ev_quiesce = ev_qs_reg;
  assign ev_quiesce_info = ev_qs_info_reg;
  assign ev_cpl_write = ev_cw_reg;
  assign rec_addr = je_addr_reg;
  assign wr_idle = (jst_reg != JE_RESP);
  assign cp_wr_valid = wr_vld_reg;
  assign cp_wr_addr = beat_addr;

endmodule

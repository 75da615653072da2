// nh_cmdproc: command processor of Nuthatch-NPU (top of the unit).
// Two descriptor rings, descriptor fetch through the cp_rd_* port, a
// 16-entry command queue with word parity, a scoreboard that issues in
// order per engine and out of order across engines (one pick per cycle),
// 16 semaphores, implicit hazards, fences, jobs with deadline and
// completion record (cp_wr_*), the abort sequence and the fault event port.
// Ring 0 wins at every job boundary: a ring 1 JOB_BEGIN is held while ring 0
// has work, and a ring 1 job prefetched across the boundary is requeued.
// Every input is registered here before use, except the ready inputs of the
// valid/ready outputs (cmd_ready, cp_rd_ready, cp_wr_ready), which come
// from flops in the engines; every output is driven from a flop. The unit
// is one module boundary so that a second copy can run in lockstep.
// Latency: last R beat to committed entry 3 cycles, to its pick 4; pick to
// cmd_valid 2 cycles; engine cpl_valid to a dependent pick 3 cycles.
// Handshakes: cmd_valid/cmd_ready per engine, cp_rd_valid/cp_rd_ready,
// cp_wr_valid/cp_wr_ready (valid withdrawn only when abort_req rises);
// cpl_valid, cp_rd_data_valid, cp_wr_resp_valid, flt_valid are pulses.
`include "nh_defs.vh"

module nh_cmdproc #(
    parameter integer AXI_DATA_W = 256,
    parameter [`NH_ENG_NUM-1:0] ENG_PRESENT = 9'h13F
) (
    // Clock and reset
    input  wire                                   clk,
    input  wire                                   rst,
    // Register file to command processor
    input  wire                                   ctrl_enable,
    input  wire                                   sw_abort,
    input  wire [           2*`NH_AXI_ADDR_W-1:0] ring_base,
    input  wire [                       2*16-1:0] ring_size,
    input  wire [                       2*16-1:0] ring_prod,
    input  wire [                            1:0] ring_enable,
    input  wire [                            1:0] ring_restart,
    input  wire                                   cmdq_inj_arm,
    input  wire [                            3:0] cmdq_inj_word,
    input  wire [                            4:0] cmdq_inj_bit,
    input  wire [                           31:0] quiesce_limit,
    output wire [                       2*16-1:0] ring_cons,
    output wire [                        2*2-1:0] ring_state,
    output wire                                   cp_busy,
    output wire                                   cp_job_active,
    output wire [                            7:0] cp_job_id,
    output wire                                   cp_aborting,
    output wire                                   cp_irq_done,
    // Pulse: a JOB_BEGIN issued (before every command of its job)
    output wire                                   cp_job_begin,
    output wire                                   cmdq_inj_done,
    // Watchdog progress of the CTRL engine
    output wire                                   cp_progress,
    // Scratchpad initialization
    input  wire                                   spad_init_done,
    // Engine issue ports (one per engine except CTRL)
    output wire [                `NH_ENG_NUM-2:0] cmd_valid,
    input  wire [                `NH_ENG_NUM-2:0] cmd_ready,
    output wire [(`NH_ENG_NUM-1)*`NH_DESC_W-1:0] cmd_desc,
    output wire [            (`NH_ENG_NUM-1)*4-1:0] cmd_tag,
    input  wire [                `NH_ENG_NUM-2:0] cpl_valid,
    input  wire [  (`NH_ENG_NUM-1)*`NH_ST_W-1:0] cpl_status,
    output wire                                   abort_req,
    input  wire [                `NH_ENG_NUM-2:0] quiesced,
    // Fault event port
    output wire                                   flt_valid,
    output wire [                  `NH_FLT_W-1:0] flt_src,
    output wire [                            7:0] flt_job,
    output wire [             `NH_FLT_INFO_W-1:0] flt_info,
    input  wire                                   flt_abort,
    input  wire                                   flt_fatal,
    // Command processor memory port (on the DMA's AXI manager)
    output wire                                   cp_rd_valid,
    input  wire                                   cp_rd_ready,
    output wire [             `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    output wire [                            7:0] cp_rd_len,
    input  wire                                   cp_rd_data_valid,
    input  wire [                 AXI_DATA_W-1:0] cp_rd_data,
    input  wire                                   cp_rd_data_last,
    input  wire [                            1:0] cp_rd_data_resp,
    output wire                                   cp_wr_valid,
    input  wire                                   cp_wr_ready,
    output wire [             `NH_AXI_ADDR_W-1:0] cp_wr_addr,
    output wire [                            7:0] cp_wr_len,
    output wire [               2*AXI_DATA_W-1:0] cp_wr_data,
    output wire [             2*AXI_DATA_W/8-1:0] cp_wr_strb,
    input  wire                                   cp_wr_resp_valid,
    input  wire [                            1:0] cp_wr_resp
);

  localparam integer NE = `NH_ENG_NUM - 1;
  localparam integer AW = `NH_AXI_ADDR_W;
  // Cycles from a fault event leaving flt_valid to the latest flt_abort
  // answer seen at the input register (fault manager latency plus margin).
  localparam integer FLT_ABORT_WINDOW = 8;

  generate
    if (AXI_DATA_W != 64 && AXI_DATA_W != 128 && AXI_DATA_W != 256 && AXI_DATA_W != 512)
    begin : g_bad_width
      $fatal(1, "nh_cmdproc: AXI_DATA_W must be 64, 128, 256 or 512");
    end
    if (!ENG_PRESENT[`NH_ENG_CTRL]) begin : g_bad_present
      $fatal(1, "nh_cmdproc: ENG_PRESENT must include NH_ENG_CTRL");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------
  reg ctrl_enable_reg;
  reg sw_abort_reg;
  reg [2*AW-1:0] ring_base_reg;
  reg [2*16-1:0] ring_size_reg;
  reg [2*16-1:0] ring_prod_reg;
  reg [1:0] ring_enable_reg;
  reg [1:0] ring_restart_reg;
  reg inj_arm_reg;
  reg [3:0] inj_word_reg;
  reg [4:0] inj_bit_reg;
  reg [31:0] quiesce_limit_reg;
  reg spad_init_done_reg;
  reg [NE-1:0] cpl_valid_reg;
  reg [NE*`NH_ST_W-1:0] cpl_status_reg;
  reg [NE-1:0] quiesced_reg;
  reg flt_abort_reg;
  reg flt_fatal_reg;
  reg rd_valid_reg;
  reg [AXI_DATA_W-1:0] rd_data_reg;
  reg rd_last_reg;
  reg [1:0] rd_resp_reg;
  reg wr_resp_valid_reg;
  reg [1:0] wr_resp_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctrl_enable_reg <= 1'b0;
      sw_abort_reg <= 1'b0;
      ring_size_reg <= {32{1'b0}};
      ring_prod_reg <= {32{1'b0}};
      ring_enable_reg <= 2'b00;
      ring_restart_reg <= 2'b00;
      inj_arm_reg <= 1'b0;
      quiesce_limit_reg <= 32'd0;
      spad_init_done_reg <= 1'b0;
      cpl_valid_reg <= {NE{1'b0}};
      quiesced_reg <= {NE{1'b0}};
      flt_abort_reg <= 1'b0;
      flt_fatal_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
      wr_resp_valid_reg <= 1'b0;
    end else begin
      ctrl_enable_reg <= ctrl_enable;
      sw_abort_reg <= sw_abort;
      ring_size_reg <= ring_size;
      ring_prod_reg <= ring_prod;
      ring_enable_reg <= ring_enable;
      ring_restart_reg <= ring_restart;
      inj_arm_reg <= cmdq_inj_arm;
      quiesce_limit_reg <= quiesce_limit;
      spad_init_done_reg <= spad_init_done;
      cpl_valid_reg <= cpl_valid & ENG_PRESENT[NE-1:0];
      quiesced_reg <= quiesced | ~ENG_PRESENT[NE-1:0];
      flt_abort_reg <= flt_abort;
      flt_fatal_reg <= flt_fatal;
      rd_valid_reg <= cp_rd_data_valid;
      wr_resp_valid_reg <= cp_wr_resp_valid;
    end
  end

  // Data inputs (datapath, no reset): each loads with the valid that
  // qualifies it, so it holds between transfers and is read only while its
  // registered valid is high. The injection word and bit load with the arm
  // pulse, which the queue captures them with one cycle later.
  always @(posedge clk) begin
    if (cmdq_inj_arm) begin
      inj_word_reg <= cmdq_inj_word;
      inj_bit_reg <= cmdq_inj_bit;
    end
  end

  always @(posedge clk) begin
    if (cp_rd_data_valid) begin
      rd_data_reg <= cp_rd_data;
      rd_last_reg <= cp_rd_data_last;
      rd_resp_reg <= cp_rd_data_resp;
    end
  end

  always @(posedge clk) begin
    if (cp_wr_resp_valid) begin
      wr_resp_reg <= cp_wr_resp;
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_cpl_in
      always @(posedge clk) begin
        if (cpl_valid[ge]) begin
          cpl_status_reg[ge*`NH_ST_W+:`NH_ST_W] <= cpl_status[ge*`NH_ST_W+:`NH_ST_W];
        end
      end
    end
  endgenerate

  // The ring base is a register-file output with no write strobe at this
  // interface: its copy follows the input every cycle so that a RING_BASE
  // write applies from the next descriptor fetch on. It is read only when a
  // fetch or a fault event forms a descriptor address.
  always @(posedge clk) begin
    ring_base_reg <= ring_base;
  end

  // ---------------------------------------------------------------------
  // Internal connections
  // ---------------------------------------------------------------------
  // Job controller
  wire job_active;
  wire [7:0] job_id;
  wire aborting;
  wire abort_busy;
  wire abort_start;
  wire halted;
  wire flush;
  wire flush_ring_valid;
  wire flush_ring;
  wire jcpl_valid;
  wire [3:0] jcpl_slot;
  wire [`NH_ST_W-1:0] jcpl_status;
  wire ev_sw_abort;
  wire ev_deadline;
  wire ev_fetch;
  wire ev_quiesce;
  wire [15:0] ev_quiesce_info;
  wire ev_cpl_write;
  wire [AW-1:0] rec_addr;
  wire wr_idle;
  // Fetch
  wire wr_valid;
  wire [1:0] wr_k;
  wire [`NH_DESC_W-1:0] wr_desc;
  wire wr_ring;
  wire [15:0] wr_idx;
  wire wr_outside;
  wire wr_jb_ok;
  wire commit_valid;
  wire commit_ok;
  wire [2:0] commit_n;
  wire fetch_err;
  wire fetch_err_ring;
  wire [AW-1:0] fetch_err_addr;
  wire rd_idle;
  wire fetch_busy;
  wire hold_r1;
  wire requeue;
  // Scheduler
  wire [3:0] wr_slot;
  wire [4:0] q_room;
  wire q_empty;
  wire q_head_r1;
  wire jobend_pending;
  wire retire_idle;
  wire retire_valid;
  wire retire_ring;
  wire [3:0] retire_slot;
  wire [`NH_ENG_NUM-1:0] eng_free;
  wire s2_valid;
  wire [3:0] s2_slot;
  wire [15:0] s2_oh;
  wire [15:0] rd_oh;
  wire retry_take;
  wire [`NH_ENG_W-1:0] s2_eng;
  wire [`NH_ST_W-1:0] s2_st;
  wire s2_is_jb;
  wire s2_is_je;
  wire s2_ring;
  wire [15:0] s2_idx;
  wire dl_valid;
  wire [3:0] dl_slot;
  wire dl_ring;
  wire [15:0] dl_idx;
  wire ovf_valid;
  wire [15:0] ovf_mask;
  wire st_valid;
  wire [`NH_ST_W-1:0] st_code;
  // Queue
  wire [`NH_DESC_W-1:0] rd_desc;
  wire rd_par_err;
  // Issue stage
  wire lcpl_valid;
  wire [3:0] lcpl_slot;
  wire [`NH_ST_W-1:0] lcpl_status;
  wire sem_clear;
  wire jb_valid;
  wire [7:0] jb_id;
  wire [31:0] jb_deadline;
  wire jb_ring;
  wire je_valid;
  wire [3:0] je_slot;
  wire [AW-1:0] je_addr;
  wire je_irq;
  wire je_err;
  wire par_abort;
  wire par_ring;
  wire s2_ev_valid;
  wire [`NH_FLT_W-1:0] s2_ev_src;
  wire [7:0] s2_ev_job;
  wire s2_ev_ring;
  wire [15:0] s2_ev_idx;
  // Fault events
  wire boundary_ok;

  // ---------------------------------------------------------------------
  // Ring fetch
  // ---------------------------------------------------------------------
  nh_cp_fetch #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_fetch (
      .clk             (clk),
      .rst             (rst),
      .ctrl_enable     (ctrl_enable_reg),
      .spad_init_done  (spad_init_done_reg),
      .ring_base       (ring_base_reg),
      .ring_size       (ring_size_reg),
      .ring_prod       (ring_prod_reg),
      .ring_enable     (ring_enable_reg),
      .ring_restart    (ring_restart_reg),
      .ring_cons       (ring_cons),
      .ring_state      (ring_state),
      .hold            (halted | flt_fatal_reg),
      .aborting        (aborting),
      .abort_start     (abort_start),
      .flush           (flush),
      .flush_ring_valid(flush_ring_valid),
      .flush_ring      (flush_ring),
      .job_active      (job_active),
      .q_head_r1       (q_head_r1),
      .hold_r1         (hold_r1),
      .requeue         (requeue),
      .q_room          (q_room),
      .retire_valid    (retire_valid),
      .retire_ring     (retire_ring),
      .wr_valid        (wr_valid),
      .wr_k            (wr_k),
      .wr_desc         (wr_desc),
      .wr_ring         (wr_ring),
      .wr_idx          (wr_idx),
      .wr_outside      (wr_outside),
      .wr_jb_ok        (wr_jb_ok),
      .commit_valid    (commit_valid),
      .commit_ok       (commit_ok),
      .commit_n        (commit_n),
      .fetch_err       (fetch_err),
      .fetch_err_ring  (fetch_err_ring),
      .fetch_err_addr  (fetch_err_addr),
      .rd_idle         (rd_idle),
      .fetch_busy      (fetch_busy),
      .cp_rd_valid     (cp_rd_valid),
      .cp_rd_ready     (cp_rd_ready),
      .cp_rd_addr      (cp_rd_addr),
      .cp_rd_len       (cp_rd_len),
      .rd_beat_valid   (rd_valid_reg),
      .rd_beat_data    (rd_data_reg),
      .rd_beat_last    (rd_last_reg),
      .rd_beat_resp    (rd_resp_reg)
  );

  // ---------------------------------------------------------------------
  // Queue storage
  // ---------------------------------------------------------------------
  nh_cp_queue u_queue (
      .clk       (clk),
      .rst       (rst),
      .wr_valid  (wr_valid),
      .wr_slot   (wr_slot),
      .wr_desc   (wr_desc),
      .inj_arm   (inj_arm_reg),
      .inj_word  (inj_word_reg),
      .inj_bit   (inj_bit_reg),
      .inj_done  (cmdq_inj_done),
      .rd_oh     (rd_oh),
      .rd_desc   (rd_desc),
      .rd_par_err(rd_par_err)
  );

  // ---------------------------------------------------------------------
  // Scoreboard and pick
  // ---------------------------------------------------------------------
  nh_cp_sched #(
      .ENG_PRESENT(ENG_PRESENT)
  ) u_sched (
      .clk           (clk),
      .rst           (rst),
      .wr_valid      (wr_valid),
      .wr_k          (wr_k),
      .wr_desc       (wr_desc),
      .wr_ring       (wr_ring),
      .wr_idx        (wr_idx),
      .wr_outside    (wr_outside),
      .wr_jb_ok      (wr_jb_ok),
      .commit_valid  (commit_valid),
      .commit_ok     (commit_ok),
      .commit_n      (commit_n),
      .wr_slot       (wr_slot),
      .q_room        (q_room),
      .q_empty       (q_empty),
      .jobend_pending(jobend_pending),
      .retire_idle   (retire_idle),
      .retire_valid  (retire_valid),
      .retire_ring   (retire_ring),
      .retire_slot   (retire_slot),
      .issue_en      (~aborting & ~retry_take),
      .boundary_ok   (boundary_ok),
      .eng_free      (eng_free),
      .flush         (flush),
      .aborting      (aborting),
      .fetch_idle    (~fetch_busy),
      .hold_r1       (hold_r1),
      .requeue       (requeue),
      .q_head_r1     (q_head_r1),
      .s2_valid      (s2_valid),
      .s2_slot       (s2_slot),
      .s2_oh         (s2_oh),
      .s2_eng        (s2_eng),
      .s2_st         (s2_st),
      .s2_is_jb      (s2_is_jb),
      .s2_is_je      (s2_is_je),
      .s2_ring       (s2_ring),
      .s2_idx        (s2_idx),
      .dl_valid      (dl_valid),
      .dl_slot       (dl_slot),
      .dl_ring       (dl_ring),
      .dl_idx        (dl_idx),
      .cpl_valid     (cpl_valid_reg),
      .cpl_status    (cpl_status_reg),
      .lcpl_valid    (lcpl_valid),
      .lcpl_slot     (lcpl_slot),
      .lcpl_status   (lcpl_status),
      .jcpl_valid    (jcpl_valid),
      .jcpl_slot     (jcpl_slot),
      .jcpl_status   (jcpl_status),
      .sem_clear     (sem_clear),
      .ovf_valid     (ovf_valid),
      .ovf_mask      (ovf_mask),
      .st_valid      (st_valid),
      .st_code       (st_code)
  );

  // ---------------------------------------------------------------------
  // Issue stage and engine issue registers
  // ---------------------------------------------------------------------
  nh_cp_issue #(
      .ENG_PRESENT(ENG_PRESENT)
  ) u_issue (
      .clk        (clk),
      .rst        (rst),
      .s2_valid   (s2_valid),
      .s2_slot    (s2_slot),
      .s2_oh      (s2_oh),
      .s2_eng     (s2_eng),
      .s2_st      (s2_st),
      .s2_is_jb   (s2_is_jb),
      .s2_is_je   (s2_is_je),
      .s2_ring    (s2_ring),
      .s2_idx     (s2_idx),
      .dl_valid   (dl_valid),
      .dl_slot    (dl_slot),
      .dl_ring    (dl_ring),
      .dl_idx     (dl_idx),
      .rd_oh      (rd_oh),
      .rd_desc    (rd_desc),
      .rd_par_err (rd_par_err),
      .job_active (job_active),
      .job_id     (job_id),
      .aborting   (aborting),
      .abort_start(abort_start),
      .boundary_ok(boundary_ok),
      .cmd_valid  (cmd_valid),
      .cmd_ready  (cmd_ready),
      .cmd_desc   (cmd_desc),
      .cmd_tag    (cmd_tag),
      .eng_free   (eng_free),
      .retry_take (retry_take),
      .lcpl_valid (lcpl_valid),
      .lcpl_slot  (lcpl_slot),
      .lcpl_status(lcpl_status),
      .sem_clear  (sem_clear),
      .jb_valid   (jb_valid),
      .jb_id      (jb_id),
      .jb_deadline(jb_deadline),
      .jb_ring    (jb_ring),
      .je_valid   (je_valid),
      .je_slot    (je_slot),
      .je_addr    (je_addr),
      .je_irq     (je_irq),
      .je_err     (je_err),
      .par_abort  (par_abort),
      .par_ring   (par_ring),
      .ev_valid   (s2_ev_valid),
      .ev_src     (s2_ev_src),
      .ev_job     (s2_ev_job),
      .ev_ring    (s2_ev_ring),
      .ev_idx     (s2_ev_idx)
  );

  // ---------------------------------------------------------------------
  // Jobs, record write, abort sequence
  // ---------------------------------------------------------------------
  nh_cp_job #(
      .AXI_DATA_W      (AXI_DATA_W),
      .FLT_ABORT_WINDOW(FLT_ABORT_WINDOW)
  ) u_job (
      .clk             (clk),
      .rst             (rst),
      .jb_valid        (jb_valid),
      .jb_id           (jb_id),
      .jb_deadline     (jb_deadline),
      .jb_ring         (jb_ring),
      .je_valid        (je_valid),
      .je_slot         (je_slot),
      .je_addr         (je_addr),
      .je_irq          (je_irq),
      .je_err          (je_err),
      .st_valid        (st_valid),
      .st_code         (st_code),
      .retire_valid    (retire_valid),
      .retire_slot     (retire_slot),
      .retire_idle     (retire_idle),
      .jobend_pending  (jobend_pending),
      .sw_abort        (sw_abort_reg),
      .flt_abort       (flt_abort_reg),
      .flt_fatal       (flt_fatal_reg),
      .par_abort       (par_abort),
      .par_ring        (par_ring),
      .fetch_err       (fetch_err),
      .fetch_err_ring  (fetch_err_ring),
      .quiesced        (quiesced_reg),
      .rd_idle         (rd_idle),
      .quiesce_limit   (quiesce_limit_reg),
      .boundary_ok     (boundary_ok),
      .job_active      (job_active),
      .job_id          (job_id),
      .aborting        (aborting),
      .abort_busy      (abort_busy),
      .abort_start     (abort_start),
      .halted          (halted),
      .abort_req       (abort_req),
      .flush           (flush),
      .flush_ring_valid(flush_ring_valid),
      .flush_ring      (flush_ring),
      .jcpl_valid      (jcpl_valid),
      .jcpl_slot       (jcpl_slot),
      .jcpl_status     (jcpl_status),
      .irq_done        (cp_irq_done),
      .ev_sw_abort     (ev_sw_abort),
      .ev_deadline     (ev_deadline),
      .ev_fetch        (ev_fetch),
      .ev_quiesce      (ev_quiesce),
      .ev_quiesce_info (ev_quiesce_info),
      .ev_cpl_write    (ev_cpl_write),
      .rec_addr        (rec_addr),
      .wr_idle         (wr_idle),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_ready     (cp_wr_ready),
      .cp_wr_addr      (cp_wr_addr),
      .cp_wr_len       (cp_wr_len),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_strb      (cp_wr_strb),
      .wr_resp_valid   (wr_resp_valid_reg),
      .wr_resp         (wr_resp_reg)
  );

  // ---------------------------------------------------------------------
  // Fault event port
  // ---------------------------------------------------------------------
  nh_cp_flt #(
      .FLT_ABORT_WINDOW(FLT_ABORT_WINDOW)
  ) u_flt (
      .clk         (clk),
      .rst         (rst),
      .ring_base   (ring_base_reg),
      .s2_valid    (s2_ev_valid),
      .s2_src      (s2_ev_src),
      .s2_job      (s2_ev_job),
      .s2_ring     (s2_ev_ring),
      .s2_idx      (s2_ev_idx),
      .ovf_valid   (ovf_valid),
      .ovf_mask    (ovf_mask),
      .job_id      (job_id),
      .sw_abort    (ev_sw_abort),
      .deadline    (ev_deadline),
      .fetch       (ev_fetch),
      .fetch_addr  (fetch_err_addr),
      .quiesce     (ev_quiesce),
      .quiesce_info(ev_quiesce_info),
      .cpl_write   (ev_cpl_write),
      .rec_addr    (rec_addr),
      .flt_valid   (flt_valid),
      .flt_src     (flt_src),
      .flt_job     (flt_job),
      .flt_info    (flt_info),
      .boundary_ok (boundary_ok)
  );

  // ---------------------------------------------------------------------
  // Status outputs (registered)
  // ---------------------------------------------------------------------
  reg busy_reg;
  reg job_active_reg;
  reg [7:0] job_id_reg;
  reg aborting_reg;
  reg progress_reg;
  reg job_begin_reg;

  // Progress (watchdog of the CTRL engine): a command in the issue stage, a
  // retirement, or a fetched descriptor written into the queue.
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= 1'b0;
      job_active_reg <= 1'b0;
      job_id_reg <= 8'd0;
      aborting_reg <= 1'b0;
      progress_reg <= 1'b0;
      job_begin_reg <= 1'b0;
    end else begin
      busy_reg <= job_active | ~q_empty | fetch_busy | ~wr_idle | abort_busy;
      job_active_reg <= job_active;
      job_id_reg <= job_id;
      aborting_reg <= abort_busy;
      progress_reg <= s2_valid | retire_valid | wr_valid;
      job_begin_reg <= jb_valid;
    end
  end

  assign cp_busy = busy_reg;
  assign cp_job_active = job_active_reg;
  assign cp_job_id = job_id_reg;
  assign cp_aborting = aborting_reg;
  assign cp_progress = progress_reg;
  assign cp_job_begin = job_begin_reg;

endmodule

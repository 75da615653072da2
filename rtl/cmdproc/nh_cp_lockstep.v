// nh_cp_lockstep: the command processor as a lockstep pair. The main copy
// (u_main) drives every output of the unit; with LOCKSTEP 1 a shadow copy
// (u_shadow, the same nh_cmdproc) runs the same inputs LS_DELAY cycles
// later and the comparator (u_cmp, nh_cp_lscmp) compares every output group
// of the two copies in every cycle from reset release on, raising a
// NH_FLT_LOCKSTEP event on its own fault event port (ls_flt_*) and serving
// the self-test injection (ls_inj_arm, ls_inj_grp, ls_inj_done). With
// LOCKSTEP 0 only the main copy is built and the comparator's outputs are 0.
// This module holds no logic besides the wiring.
// Latency: that of nh_cmdproc on every port of the main copy; a mismatch
// reaches ls_flt_valid LS_DELAY + 2 cycles after the differing output.
// Handshakes: those of nh_cmdproc; ls_inj_arm, ls_inj_done and ls_flt_valid
// are pulses.
`include "nh_defs.vh"

module nh_cp_lockstep #(
    parameter integer AXI_DATA_W = 256,
    parameter [`NH_ENG_NUM-1:0] ENG_PRESENT = 9'h13F,
    // 1: main copy, shadow copy and comparator; 0: the main copy only
    parameter integer LOCKSTEP = 1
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
    // Lockstep comparator self-test
    input  wire                                   ls_inj_arm,
    input  wire [                `NH_LS_GRP_W-1:0] ls_inj_grp,
    output wire                                   ls_inj_done,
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
    // Fault event port of the command processor (the main copy)
    output wire                                   flt_valid,
    output wire [                  `NH_FLT_W-1:0] flt_src,
    output wire [                            7:0] flt_job,
    output wire [             `NH_FLT_INFO_W-1:0] flt_info,
    input  wire                                   flt_abort,
    input  wire                                   flt_fatal,
    // Fault event port of the lockstep comparator
    output wire                                   ls_flt_valid,
    output wire [                  `NH_FLT_W-1:0] ls_flt_src,
    output wire [                            7:0] ls_flt_job,
    output wire [             `NH_FLT_INFO_W-1:0] ls_flt_info,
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
  localparam integer DW = `NH_DESC_W;
  // Shadow delay in cycles (time diversity against common-cause faults)
  localparam integer LS_DELAY = 2;

  // Lowest present engine port: the ports carry one offer register, so its
  // descriptor and tag stand for every port's.
  function integer first_port;
    input [NE-1:0] present;
    integer k;
    begin
      first_port = 0;
      for (k = NE - 1; k >= 0; k = k - 1) begin
        if (present[k]) begin
          first_port = k;
        end
      end
    end
  endfunction

  localparam integer PORT0 = first_port(ENG_PRESENT[NE-1:0]);

  generate
    if (LOCKSTEP != 0 && LOCKSTEP != 1) begin : g_bad_lockstep
      $fatal(1, "nh_cp_lockstep: LOCKSTEP must be 0 or 1");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Main copy: drives the unit's outputs
  // ---------------------------------------------------------------------
  nh_cmdproc #(
      .AXI_DATA_W (AXI_DATA_W),
      .ENG_PRESENT(ENG_PRESENT)
  ) u_main (
      .clk             (clk),
      .rst             (rst),
      .ctrl_enable     (ctrl_enable),
      .sw_abort        (sw_abort),
      .ring_base       (ring_base),
      .ring_size       (ring_size),
      .ring_prod       (ring_prod),
      .ring_enable     (ring_enable),
      .ring_restart    (ring_restart),
      .cmdq_inj_arm    (cmdq_inj_arm),
      .cmdq_inj_word   (cmdq_inj_word),
      .cmdq_inj_bit    (cmdq_inj_bit),
      .quiesce_limit   (quiesce_limit),
      .ring_cons       (ring_cons),
      .ring_state      (ring_state),
      .cp_busy         (cp_busy),
      .cp_job_active   (cp_job_active),
      .cp_job_id       (cp_job_id),
      .cp_aborting     (cp_aborting),
      .cp_irq_done     (cp_irq_done),
      .cp_job_begin    (cp_job_begin),
      .cmdq_inj_done   (cmdq_inj_done),
      .cp_progress     (cp_progress),
      .spad_init_done  (spad_init_done),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_desc        (cmd_desc),
      .cmd_tag         (cmd_tag),
      .cpl_valid       (cpl_valid),
      .cpl_status      (cpl_status),
      .abort_req       (abort_req),
      .quiesced        (quiesced),
      .flt_valid       (flt_valid),
      .flt_src         (flt_src),
      .flt_job         (flt_job),
      .flt_info        (flt_info),
      .flt_abort       (flt_abort),
      .flt_fatal       (flt_fatal),
      .cp_rd_valid     (cp_rd_valid),
      .cp_rd_ready     (cp_rd_ready),
      .cp_rd_addr      (cp_rd_addr),
      .cp_rd_len       (cp_rd_len),
      .cp_rd_data_valid(cp_rd_data_valid),
      .cp_rd_data      (cp_rd_data),
      .cp_rd_data_last (cp_rd_data_last),
      .cp_rd_data_resp (cp_rd_data_resp),
      .cp_wr_valid     (cp_wr_valid),
      .cp_wr_ready     (cp_wr_ready),
      .cp_wr_addr      (cp_wr_addr),
      .cp_wr_len       (cp_wr_len),
      .cp_wr_data      (cp_wr_data),
      .cp_wr_strb      (cp_wr_strb),
      .cp_wr_resp_valid(cp_wr_resp_valid),
      .cp_wr_resp      (cp_wr_resp)
  );

  generate
    if (LOCKSTEP != 0) begin : g_lockstep
      // -------------------------------------------------------------------
      // Shadow copy: inputs and reset from the comparator's delay lines,
      // outputs only to the comparator
      // -------------------------------------------------------------------
      wire shadow_rst;
      wire shadow_ctrl_enable;
      wire shadow_sw_abort;
      wire [2*`NH_AXI_ADDR_W-1:0] shadow_ring_base;
      wire [2*16-1:0] shadow_ring_size;
      wire [2*16-1:0] shadow_ring_prod;
      wire [1:0] shadow_ring_enable;
      wire [1:0] shadow_ring_restart;
      wire shadow_cmdq_inj_arm;
      wire [3:0] shadow_cmdq_inj_word;
      wire [4:0] shadow_cmdq_inj_bit;
      wire [31:0] shadow_quiesce_limit;
      wire shadow_spad_init_done;
      wire [NE-1:0] shadow_cmd_ready;
      wire [NE-1:0] shadow_cpl_valid;
      wire [NE*`NH_ST_W-1:0] shadow_cpl_status;
      wire [NE-1:0] shadow_quiesced;
      wire shadow_flt_abort;
      wire shadow_flt_fatal;
      wire shadow_cp_rd_ready;
      wire shadow_cp_rd_data_valid;
      wire [AXI_DATA_W-1:0] shadow_cp_rd_data;
      wire shadow_cp_rd_data_last;
      wire [1:0] shadow_cp_rd_data_resp;
      wire shadow_cp_wr_ready;
      wire shadow_cp_wr_resp_valid;
      wire [1:0] shadow_cp_wr_resp;
      wire [2*16-1:0] shadow_ring_cons;
      wire [2*2-1:0] shadow_ring_state;
      wire shadow_cp_busy;
      wire shadow_cp_job_active;
      wire [7:0] shadow_cp_job_id;
      wire shadow_cp_aborting;
      wire shadow_cp_irq_done;
      wire shadow_cp_job_begin;
      wire shadow_cmdq_inj_done;
      wire shadow_cp_progress;
      wire [NE-1:0] shadow_cmd_valid;
      wire shadow_abort_req;
      wire shadow_flt_valid;
      wire [`NH_FLT_W-1:0] shadow_flt_src;
      wire [7:0] shadow_flt_job;
      wire [`NH_FLT_INFO_W-1:0] shadow_flt_info;
      wire shadow_cp_rd_valid;
      wire [`NH_AXI_ADDR_W-1:0] shadow_cp_rd_addr;
      wire [7:0] shadow_cp_rd_len;
      wire shadow_cp_wr_valid;
      wire [`NH_AXI_ADDR_W-1:0] shadow_cp_wr_addr;
      wire [7:0] shadow_cp_wr_len;
      wire [2*AXI_DATA_W-1:0] shadow_cp_wr_data;
      wire [2*AXI_DATA_W/8-1:0] shadow_cp_wr_strb;
      // Only the lowest present port's descriptor and tag are compared.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NE*DW-1:0] shadow_cmd_desc;
      wire [NE*4-1:0] shadow_cmd_tag;
      /* verilator lint_on UNUSEDSIGNAL */

      nh_cmdproc #(
          .AXI_DATA_W (AXI_DATA_W),
          .ENG_PRESENT(ENG_PRESENT)
      ) u_shadow (
          .clk             (clk),
          .rst             (shadow_rst),
          .ctrl_enable     (shadow_ctrl_enable),
          .sw_abort        (shadow_sw_abort),
          .ring_base       (shadow_ring_base),
          .ring_size       (shadow_ring_size),
          .ring_prod       (shadow_ring_prod),
          .ring_enable     (shadow_ring_enable),
          .ring_restart    (shadow_ring_restart),
          .cmdq_inj_arm    (shadow_cmdq_inj_arm),
          .cmdq_inj_word   (shadow_cmdq_inj_word),
          .cmdq_inj_bit    (shadow_cmdq_inj_bit),
          .quiesce_limit   (shadow_quiesce_limit),
          .ring_cons       (shadow_ring_cons),
          .ring_state      (shadow_ring_state),
          .cp_busy         (shadow_cp_busy),
          .cp_job_active   (shadow_cp_job_active),
          .cp_job_id       (shadow_cp_job_id),
          .cp_aborting     (shadow_cp_aborting),
          .cp_irq_done     (shadow_cp_irq_done),
          .cp_job_begin    (shadow_cp_job_begin),
          .cmdq_inj_done   (shadow_cmdq_inj_done),
          .cp_progress     (shadow_cp_progress),
          .spad_init_done  (shadow_spad_init_done),
          .cmd_valid       (shadow_cmd_valid),
          .cmd_ready       (shadow_cmd_ready),
          .cmd_desc        (shadow_cmd_desc),
          .cmd_tag         (shadow_cmd_tag),
          .cpl_valid       (shadow_cpl_valid),
          .cpl_status      (shadow_cpl_status),
          .abort_req       (shadow_abort_req),
          .quiesced        (shadow_quiesced),
          .flt_valid       (shadow_flt_valid),
          .flt_src         (shadow_flt_src),
          .flt_job         (shadow_flt_job),
          .flt_info        (shadow_flt_info),
          .flt_abort       (shadow_flt_abort),
          .flt_fatal       (shadow_flt_fatal),
          .cp_rd_valid     (shadow_cp_rd_valid),
          .cp_rd_ready     (shadow_cp_rd_ready),
          .cp_rd_addr      (shadow_cp_rd_addr),
          .cp_rd_len       (shadow_cp_rd_len),
          .cp_rd_data_valid(shadow_cp_rd_data_valid),
          .cp_rd_data      (shadow_cp_rd_data),
          .cp_rd_data_last (shadow_cp_rd_data_last),
          .cp_rd_data_resp (shadow_cp_rd_data_resp),
          .cp_wr_valid     (shadow_cp_wr_valid),
          .cp_wr_ready     (shadow_cp_wr_ready),
          .cp_wr_addr      (shadow_cp_wr_addr),
          .cp_wr_len       (shadow_cp_wr_len),
          .cp_wr_data      (shadow_cp_wr_data),
          .cp_wr_strb      (shadow_cp_wr_strb),
          .cp_wr_resp_valid(shadow_cp_wr_resp_valid),
          .cp_wr_resp      (shadow_cp_wr_resp)
      );

      // -------------------------------------------------------------------
      // Comparator
      // -------------------------------------------------------------------
      nh_cp_lscmp #(
          .AXI_DATA_W(AXI_DATA_W),
          .DELAY     (LS_DELAY)
      ) u_cmp (
          .clk                    (clk),
          .rst                    (rst),
          .ctrl_enable            (ctrl_enable),
          .sw_abort               (sw_abort),
          .ring_base              (ring_base),
          .ring_size              (ring_size),
          .ring_prod              (ring_prod),
          .ring_enable            (ring_enable),
          .ring_restart           (ring_restart),
          .cmdq_inj_arm           (cmdq_inj_arm),
          .cmdq_inj_word          (cmdq_inj_word),
          .cmdq_inj_bit           (cmdq_inj_bit),
          .quiesce_limit          (quiesce_limit),
          .spad_init_done         (spad_init_done),
          .cmd_ready              (cmd_ready),
          .cpl_valid              (cpl_valid),
          .cpl_status             (cpl_status),
          .quiesced               (quiesced),
          .flt_abort              (flt_abort),
          .flt_fatal              (flt_fatal),
          .cp_rd_ready            (cp_rd_ready),
          .cp_rd_data_valid       (cp_rd_data_valid),
          .cp_rd_data             (cp_rd_data),
          .cp_rd_data_last        (cp_rd_data_last),
          .cp_rd_data_resp        (cp_rd_data_resp),
          .cp_wr_ready            (cp_wr_ready),
          .cp_wr_resp_valid       (cp_wr_resp_valid),
          .cp_wr_resp             (cp_wr_resp),
          .shadow_rst             (shadow_rst),
          .shadow_ctrl_enable     (shadow_ctrl_enable),
          .shadow_sw_abort        (shadow_sw_abort),
          .shadow_ring_base       (shadow_ring_base),
          .shadow_ring_size       (shadow_ring_size),
          .shadow_ring_prod       (shadow_ring_prod),
          .shadow_ring_enable     (shadow_ring_enable),
          .shadow_ring_restart    (shadow_ring_restart),
          .shadow_cmdq_inj_arm    (shadow_cmdq_inj_arm),
          .shadow_cmdq_inj_word   (shadow_cmdq_inj_word),
          .shadow_cmdq_inj_bit    (shadow_cmdq_inj_bit),
          .shadow_quiesce_limit   (shadow_quiesce_limit),
          .shadow_spad_init_done  (shadow_spad_init_done),
          .shadow_cmd_ready       (shadow_cmd_ready),
          .shadow_cpl_valid       (shadow_cpl_valid),
          .shadow_cpl_status      (shadow_cpl_status),
          .shadow_quiesced        (shadow_quiesced),
          .shadow_flt_abort       (shadow_flt_abort),
          .shadow_flt_fatal       (shadow_flt_fatal),
          .shadow_cp_rd_ready     (shadow_cp_rd_ready),
          .shadow_cp_rd_data_valid(shadow_cp_rd_data_valid),
          .shadow_cp_rd_data      (shadow_cp_rd_data),
          .shadow_cp_rd_data_last (shadow_cp_rd_data_last),
          .shadow_cp_rd_data_resp (shadow_cp_rd_data_resp),
          .shadow_cp_wr_ready     (shadow_cp_wr_ready),
          .shadow_cp_wr_resp_valid(shadow_cp_wr_resp_valid),
          .shadow_cp_wr_resp      (shadow_cp_wr_resp),
          .main_ring_cons         (ring_cons),
          .main_ring_state        (ring_state),
          .main_cp_busy           (cp_busy),
          .main_cp_job_active     (cp_job_active),
          .main_cp_job_id         (cp_job_id),
          .main_cp_aborting       (cp_aborting),
          .main_cp_irq_done       (cp_irq_done),
          .main_cp_job_begin      (cp_job_begin),
          .main_cmdq_inj_done     (cmdq_inj_done),
          .main_cp_progress       (cp_progress),
          .main_cmd_valid         (cmd_valid),
          .main_cmd_desc          (cmd_desc[PORT0*DW+:DW]),
          .main_cmd_tag           (cmd_tag[PORT0*4+:4]),
          .main_abort_req         (abort_req),
          .main_flt_valid         (flt_valid),
          .main_flt_src           (flt_src),
          .main_flt_job           (flt_job),
          .main_flt_info          (flt_info),
          .main_cp_rd_valid       (cp_rd_valid),
          .main_cp_rd_addr        (cp_rd_addr),
          .main_cp_rd_len         (cp_rd_len),
          .main_cp_wr_valid       (cp_wr_valid),
          .main_cp_wr_addr        (cp_wr_addr),
          .main_cp_wr_len         (cp_wr_len),
          .main_cp_wr_data        (cp_wr_data),
          .main_cp_wr_strb        (cp_wr_strb),
          .shadow_ring_cons       (shadow_ring_cons),
          .shadow_ring_state      (shadow_ring_state),
          .shadow_cp_busy         (shadow_cp_busy),
          .shadow_cp_job_active   (shadow_cp_job_active),
          .shadow_cp_job_id       (shadow_cp_job_id),
          .shadow_cp_aborting     (shadow_cp_aborting),
          .shadow_cp_irq_done     (shadow_cp_irq_done),
          .shadow_cp_job_begin    (shadow_cp_job_begin),
          .shadow_cmdq_inj_done   (shadow_cmdq_inj_done),
          .shadow_cp_progress     (shadow_cp_progress),
          .shadow_cmd_valid       (shadow_cmd_valid),
          .shadow_cmd_desc        (shadow_cmd_desc[PORT0*DW+:DW]),
          .shadow_cmd_tag         (shadow_cmd_tag[PORT0*4+:4]),
          .shadow_abort_req       (shadow_abort_req),
          .shadow_flt_valid       (shadow_flt_valid),
          .shadow_flt_src         (shadow_flt_src),
          .shadow_flt_job         (shadow_flt_job),
          .shadow_flt_info        (shadow_flt_info),
          .shadow_cp_rd_valid     (shadow_cp_rd_valid),
          .shadow_cp_rd_addr      (shadow_cp_rd_addr),
          .shadow_cp_rd_len       (shadow_cp_rd_len),
          .shadow_cp_wr_valid     (shadow_cp_wr_valid),
          .shadow_cp_wr_addr      (shadow_cp_wr_addr),
          .shadow_cp_wr_len       (shadow_cp_wr_len),
          .shadow_cp_wr_data      (shadow_cp_wr_data),
          .shadow_cp_wr_strb      (shadow_cp_wr_strb),
          .ls_inj_arm             (ls_inj_arm),
          .ls_inj_grp             (ls_inj_grp),
          .ls_inj_done            (ls_inj_done),
          .flt_valid              (ls_flt_valid),
          .flt_src                (ls_flt_src),
          .flt_job                (ls_flt_job),
          .flt_info               (ls_flt_info)
      );
    end else begin : g_single
      wire unused_ls_inj;

      assign unused_ls_inj = ls_inj_arm | (|ls_inj_grp);
      assign ls_inj_done   = 1'b0;
      assign ls_flt_valid  = 1'b0;
      assign ls_flt_src    = `NH_FLT_LOCKSTEP;
      assign ls_flt_job    = 8'd0;
      assign ls_flt_info   = {`NH_FLT_INFO_W{1'b0}};
    end
  endgenerate

endmodule

// nh_cp_lscmp: lockstep comparator of the command processor pair. Delays
// every input of the main copy by DELAY cycles for the shadow copy and
// stretches the reset by DELAY cycles for it; delays every compared output
// of the main copy by DELAY cycles and compares it with the shadow's output
// of the same cycle, one registered compare per output group (NH_LS_GRP_*:
// control bits every cycle, payloads while the main copy's valid is high);
// raises one NH_FLT_LOCKSTEP event per run of mismatching cycles, with the
// first differing group and the group mask in flt_info. The self-test
// (ls_inj_arm, ls_inj_grp) inverts one control bit of the shadow's side of
// one compare.
// Latency: a main output of cycle t is compared in t+DELAY, mm_reg in
// t+DELAY+1, flt_valid in t+DELAY+2. ls_inj_arm in cycle a: inverted compare
// in a+1 (or the first later cycle with the compare enabled), ls_inj_done
// and mm_reg in a+2, flt_valid in a+3.
// Handshakes: none; ls_inj_arm, ls_inj_done and flt_valid are pulses.
`include "nh_defs.vh"

module nh_cp_lscmp #(
    parameter integer AXI_DATA_W = 256,
    parameter integer DELAY      = 2
) (
    // Clock and reset
    input  wire                                clk,
    input  wire                                rst,
    // Inputs of the main copy: register file to command processor
    input  wire                                ctrl_enable,
    input  wire                                sw_abort,
    input  wire [        2*`NH_AXI_ADDR_W-1:0] ring_base,
    input  wire [                    2*16-1:0] ring_size,
    input  wire [                    2*16-1:0] ring_prod,
    input  wire [                         1:0] ring_enable,
    input  wire [                         1:0] ring_restart,
    input  wire                                cmdq_inj_arm,
    input  wire [                         3:0] cmdq_inj_word,
    input  wire [                         4:0] cmdq_inj_bit,
    input  wire [                        31:0] quiesce_limit,
    input  wire                                spad_init_done,
    // Inputs of the main copy: engine issue ports
    input  wire [             `NH_ENG_NUM-2:0] cmd_ready,
    input  wire [             `NH_ENG_NUM-2:0] cpl_valid,
    input  wire [(`NH_ENG_NUM-1)*`NH_ST_W-1:0] cpl_status,
    input  wire [             `NH_ENG_NUM-2:0] quiesced,
    // Inputs of the main copy: fault manager
    input  wire                                flt_abort,
    input  wire                                flt_fatal,
    // Inputs of the main copy: memory port
    input  wire                                cp_rd_ready,
    input  wire                                cp_rd_data_valid,
    input  wire [              AXI_DATA_W-1:0] cp_rd_data,
    input  wire                                cp_rd_data_last,
    input  wire [                         1:0] cp_rd_data_resp,
    input  wire                                cp_wr_ready,
    input  wire                                cp_wr_resp_valid,
    input  wire [                         1:0] cp_wr_resp,
    // Shadow copy's reset and inputs, DELAY cycles behind
    output wire                                shadow_rst,
    output wire                                shadow_ctrl_enable,
    output wire                                shadow_sw_abort,
    output wire [        2*`NH_AXI_ADDR_W-1:0] shadow_ring_base,
    output wire [                    2*16-1:0] shadow_ring_size,
    output wire [                    2*16-1:0] shadow_ring_prod,
    output wire [                         1:0] shadow_ring_enable,
    output wire [                         1:0] shadow_ring_restart,
    output wire                                shadow_cmdq_inj_arm,
    output wire [                         3:0] shadow_cmdq_inj_word,
    output wire [                         4:0] shadow_cmdq_inj_bit,
    output wire [                        31:0] shadow_quiesce_limit,
    output wire                                shadow_spad_init_done,
    output wire [             `NH_ENG_NUM-2:0] shadow_cmd_ready,
    output wire [             `NH_ENG_NUM-2:0] shadow_cpl_valid,
    output wire [(`NH_ENG_NUM-1)*`NH_ST_W-1:0] shadow_cpl_status,
    output wire [             `NH_ENG_NUM-2:0] shadow_quiesced,
    output wire                                shadow_flt_abort,
    output wire                                shadow_flt_fatal,
    output wire                                shadow_cp_rd_ready,
    output wire                                shadow_cp_rd_data_valid,
    output wire [              AXI_DATA_W-1:0] shadow_cp_rd_data,
    output wire                                shadow_cp_rd_data_last,
    output wire [                         1:0] shadow_cp_rd_data_resp,
    output wire                                shadow_cp_wr_ready,
    output wire                                shadow_cp_wr_resp_valid,
    output wire [                         1:0] shadow_cp_wr_resp,
    // Compared outputs of the main copy (the block's outputs)
    input  wire [                    2*16-1:0] main_ring_cons,
    input  wire [                     2*2-1:0] main_ring_state,
    input  wire                                main_cp_busy,
    input  wire                                main_cp_job_active,
    input  wire [                         7:0] main_cp_job_id,
    input  wire                                main_cp_aborting,
    input  wire                                main_cp_irq_done,
    input  wire                                main_cp_job_begin,
    input  wire                                main_cmdq_inj_done,
    input  wire                                main_cp_progress,
    input  wire [             `NH_ENG_NUM-2:0] main_cmd_valid,
    // Descriptor and tag of the lowest present engine port
    input  wire [              `NH_DESC_W-1:0] main_cmd_desc,
    input  wire [                         3:0] main_cmd_tag,
    input  wire                                main_abort_req,
    input  wire                                main_flt_valid,
    input  wire [               `NH_FLT_W-1:0] main_flt_src,
    input  wire [                         7:0] main_flt_job,
    input  wire [          `NH_FLT_INFO_W-1:0] main_flt_info,
    input  wire                                main_cp_rd_valid,
    input  wire [          `NH_AXI_ADDR_W-1:0] main_cp_rd_addr,
    input  wire [                         7:0] main_cp_rd_len,
    input  wire                                main_cp_wr_valid,
    input  wire [          `NH_AXI_ADDR_W-1:0] main_cp_wr_addr,
    input  wire [                         7:0] main_cp_wr_len,
    input  wire [            2*AXI_DATA_W-1:0] main_cp_wr_data,
    input  wire [          2*AXI_DATA_W/8-1:0] main_cp_wr_strb,
    // Compared outputs of the shadow copy (same signals, same port slice)
    input  wire [                    2*16-1:0] shadow_ring_cons,
    input  wire [                     2*2-1:0] shadow_ring_state,
    input  wire                                shadow_cp_busy,
    input  wire                                shadow_cp_job_active,
    input  wire [                         7:0] shadow_cp_job_id,
    input  wire                                shadow_cp_aborting,
    input  wire                                shadow_cp_irq_done,
    input  wire                                shadow_cp_job_begin,
    input  wire                                shadow_cmdq_inj_done,
    input  wire                                shadow_cp_progress,
    input  wire [             `NH_ENG_NUM-2:0] shadow_cmd_valid,
    input  wire [              `NH_DESC_W-1:0] shadow_cmd_desc,
    input  wire [                         3:0] shadow_cmd_tag,
    input  wire                                shadow_abort_req,
    input  wire                                shadow_flt_valid,
    input  wire [               `NH_FLT_W-1:0] shadow_flt_src,
    input  wire [                         7:0] shadow_flt_job,
    input  wire [          `NH_FLT_INFO_W-1:0] shadow_flt_info,
    input  wire                                shadow_cp_rd_valid,
    input  wire [          `NH_AXI_ADDR_W-1:0] shadow_cp_rd_addr,
    input  wire [                         7:0] shadow_cp_rd_len,
    input  wire                                shadow_cp_wr_valid,
    input  wire [          `NH_AXI_ADDR_W-1:0] shadow_cp_wr_addr,
    input  wire [                         7:0] shadow_cp_wr_len,
    input  wire [            2*AXI_DATA_W-1:0] shadow_cp_wr_data,
    input  wire [          2*AXI_DATA_W/8-1:0] shadow_cp_wr_strb,
    // Self-test injection (register file)
    input  wire                                ls_inj_arm,
    input  wire [             `NH_LS_GRP_W-1:0] ls_inj_grp,
    output wire                                ls_inj_done,
    // Fault event port
    output wire                                flt_valid,
    output wire [               `NH_FLT_W-1:0] flt_src,
    output wire [                         7:0] flt_job,
    output wire [          `NH_FLT_INFO_W-1:0] flt_info
);

  localparam integer NE = `NH_ENG_NUM - 1;
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer DW = `NH_DESC_W;
  localparam integer STW = `NH_ST_W;
  localparam integer IW = `NH_FLT_INFO_W;
  localparam integer NG = `NH_LS_GRP_NUM;
  localparam integer GW = `NH_LS_GRP_W;
  localparam integer G_ENG = {29'd0, `NH_LS_GRP_ENG};
  localparam integer G_RD = {29'd0, `NH_LS_GRP_RD};
  localparam integer G_WR = {29'd0, `NH_LS_GRP_WR};
  localparam integer G_FLT = {29'd0, `NH_LS_GRP_FLT};
  localparam integer G_STATUS = {29'd0, `NH_LS_GRP_STATUS};
  localparam integer INFO_GRP_LSB = `NH_LS_INFO_GRP_LSB;
  localparam integer INFO_MASK_LSB = `NH_LS_INFO_MASK_LSB;
  // Shadow input lines: control bits, and the payloads with their valids
  localparam integer IN_CTL_W = 2 + 2 * AW + 2 * 16 + 2 * 16 + 2 + 2 + 1 + 32 + 1 + 3 * NE + 6;
  localparam integer INJ_W = 4 + 5;
  localparam integer RD_W = AXI_DATA_W + 1 + 2;
  // Compared groups: control bits and payloads of the main copy's outputs
  localparam integer ENG_C_W = NE + 1;
  localparam integer ENG_D_W = DW + 4;
  localparam integer RD_D_W = AW + 8;
  localparam integer WR_D_W = AW + 8 + 2 * AXI_DATA_W + 2 * AXI_DATA_W / 8;
  localparam integer FLT_D_W = `NH_FLT_W + 8 + IW;
  // STATUS control bits: ring_cons, ring_state, cp_job_id and seven single
  // bits, cp_busy the lowest (its self-test bit), cp_job_id above the seven
  localparam integer ST_C_W = 2 * 16 + 2 * 2 + 8 + 7;
  localparam integer ST_JOB_LSB = 7;

  generate
    if (DELAY < 2 || DELAY > 8) begin : g_bad_delay
      $fatal(1, "nh_cp_lscmp: DELAY must be 2..8");
    end
    if (NG > IW - INFO_MASK_LSB || (1 << GW) < NG || INFO_MASK_LSB < GW) begin : g_bad_groups
      $fatal(1, "nh_cp_lscmp: the group code and mask must fit flt_info");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Shadow reset and compare enable
  // ---------------------------------------------------------------------
  // srst_reg[k] is high when rst was high in one of the k+1 previous
  // cycles, so the shadow leaves its reset DELAY cycles after the main copy
  // and its state in cycle t+DELAY is the main copy's of cycle t. en_reg is
  // its complement from the other side: the compare of cycle t runs when
  // rst was low in all DELAY previous cycles, that is when the delay line
  // presents main outputs of cycles after the reset.
  reg [DELAY-1:0] srst_reg;
  reg [DELAY-1:0] en_reg;
  wire            cmp_en;

  always @(posedge clk) begin
    if (rst) begin
      srst_reg <= {DELAY{1'b1}};
      en_reg   <= {DELAY{1'b0}};
    end else begin
      srst_reg <= {srst_reg[DELAY-2:0], 1'b0};
      en_reg   <= {en_reg[DELAY-2:0], 1'b1};
    end
  end

  assign shadow_rst = srst_reg[DELAY-1];
  assign cmp_en = en_reg[DELAY-1];

  // ---------------------------------------------------------------------
  // Shadow input delay lines
  // ---------------------------------------------------------------------
  // The ready inputs enter the main copy's handshakes combinationally; the
  // shadow gets them through the same DELAY registers as every other input,
  // so both copies see one input sequence, the shadow DELAY cycles later.
  nh_cp_ls_dly #(
      .W    (IN_CTL_W),
      .DEPTH(DELAY)
  ) u_dly_in_ctl (
      .clk(clk),
      .rst(rst),
      .vld(1'b0),
      .d({
        ctrl_enable,
        sw_abort,
        ring_base,
        ring_size,
        ring_prod,
        ring_enable,
        ring_restart,
        cmdq_inj_arm,
        quiesce_limit,
        spad_init_done,
        cmd_ready,
        cpl_valid,
        quiesced,
        flt_abort,
        flt_fatal,
        cp_rd_ready,
        cp_rd_data_valid,
        cp_wr_ready,
        cp_wr_resp_valid
      }),
      .q({
        shadow_ctrl_enable,
        shadow_sw_abort,
        shadow_ring_base,
        shadow_ring_size,
        shadow_ring_prod,
        shadow_ring_enable,
        shadow_ring_restart,
        shadow_cmdq_inj_arm,
        shadow_quiesce_limit,
        shadow_spad_init_done,
        shadow_cmd_ready,
        shadow_cpl_valid,
        shadow_quiesced,
        shadow_flt_abort,
        shadow_flt_fatal,
        shadow_cp_rd_ready,
        shadow_cp_rd_data_valid,
        shadow_cp_wr_ready,
        shadow_cp_wr_resp_valid
      })
  );

  nh_cp_ls_dly #(
      .W      (INJ_W),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_in_inj (
      .clk(clk),
      .rst(rst),
      .vld(cmdq_inj_arm),
      .d  ({cmdq_inj_word, cmdq_inj_bit}),
      .q  ({shadow_cmdq_inj_word, shadow_cmdq_inj_bit})
  );

  nh_cp_ls_dly #(
      .W      (RD_W),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_in_rd (
      .clk(clk),
      .rst(rst),
      .vld(cp_rd_data_valid),
      .d  ({cp_rd_data, cp_rd_data_last, cp_rd_data_resp}),
      .q  ({shadow_cp_rd_data, shadow_cp_rd_data_last, shadow_cp_rd_data_resp})
  );

  nh_cp_ls_dly #(
      .W      (2),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_in_wr (
      .clk(clk),
      .rst(rst),
      .vld(cp_wr_resp_valid),
      .d  (cp_wr_resp),
      .q  (shadow_cp_wr_resp)
  );

  genvar ge;
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_dly_in_cpl
      nh_cp_ls_dly #(
          .W      (STW),
          .DEPTH  (DELAY),
          .PAYLOAD(1)
      ) u_dly (
          .clk(clk),
          .rst(rst),
          .vld(cpl_valid[ge]),
          .d  (cpl_status[ge*STW+:STW]),
          .q  (shadow_cpl_status[ge*STW+:STW])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Main output delay lines
  // ---------------------------------------------------------------------
  wire [ENG_C_W-1:0] eng_c_d;
  wire [ENG_D_W-1:0] eng_d_d;
  wire               rd_c_d;
  wire [ RD_D_W-1:0] rd_d_d;
  wire               wr_c_d;
  wire [ WR_D_W-1:0] wr_d_d;
  wire               flt_c_d;
  wire [FLT_D_W-1:0] flt_d_d;
  wire [ ST_C_W-1:0] st_c_d;

  nh_cp_ls_dly #(
      .W    (ENG_C_W),
      .DEPTH(DELAY)
  ) u_dly_eng_c (
      .clk(clk),
      .rst(rst),
      .vld(1'b0),
      .d  ({main_abort_req, main_cmd_valid}),
      .q  (eng_c_d)
  );

  nh_cp_ls_dly #(
      .W      (ENG_D_W),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_eng_d (
      .clk(clk),
      .rst(rst),
      .vld(|main_cmd_valid),
      .d  ({main_cmd_tag, main_cmd_desc}),
      .q  (eng_d_d)
  );

  nh_cp_ls_dly #(
      .W    (1),
      .DEPTH(DELAY)
  ) u_dly_rd_c (
      .clk(clk),
      .rst(rst),
      .vld(1'b0),
      .d  (main_cp_rd_valid),
      .q  (rd_c_d)
  );

  nh_cp_ls_dly #(
      .W      (RD_D_W),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_rd_d (
      .clk(clk),
      .rst(rst),
      .vld(main_cp_rd_valid),
      .d  ({main_cp_rd_len, main_cp_rd_addr}),
      .q  (rd_d_d)
  );

  nh_cp_ls_dly #(
      .W    (1),
      .DEPTH(DELAY)
  ) u_dly_wr_c (
      .clk(clk),
      .rst(rst),
      .vld(1'b0),
      .d  (main_cp_wr_valid),
      .q  (wr_c_d)
  );

  nh_cp_ls_dly #(
      .W      (WR_D_W),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_wr_d (
      .clk(clk),
      .rst(rst),
      .vld(main_cp_wr_valid),
      .d  ({main_cp_wr_strb, main_cp_wr_data, main_cp_wr_len, main_cp_wr_addr}),
      .q  (wr_d_d)
  );

  nh_cp_ls_dly #(
      .W    (1),
      .DEPTH(DELAY)
  ) u_dly_flt_c (
      .clk(clk),
      .rst(rst),
      .vld(1'b0),
      .d  (main_flt_valid),
      .q  (flt_c_d)
  );

  nh_cp_ls_dly #(
      .W      (FLT_D_W),
      .DEPTH  (DELAY),
      .PAYLOAD(1)
  ) u_dly_flt_d (
      .clk(clk),
      .rst(rst),
      .vld(main_flt_valid),
      .d  ({main_flt_info, main_flt_job, main_flt_src}),
      .q  (flt_d_d)
  );

  nh_cp_ls_dly #(
      .W    (ST_C_W),
      .DEPTH(DELAY)
  ) u_dly_st_c (
      .clk(clk),
      .rst(rst),
      .vld(1'b0),
      .d({
        main_ring_cons,
        main_ring_state,
        main_cp_job_id,
        main_cp_job_active,
        main_cp_aborting,
        main_cp_irq_done,
        main_cp_job_begin,
        main_cmdq_inj_done,
        main_cp_progress,
        main_cp_busy
      }),
      .q(st_c_d)
  );

  // ---------------------------------------------------------------------
  // Self-test injection
  // ---------------------------------------------------------------------
  // The arm is registered with its group and taken in the first cycle in
  // which the compare runs; an arm in the cycle of a take is the next one.
  reg           inj_pend_reg;
  reg           inj_pend_next;
  reg  [GW-1:0] inj_grp_reg;
  reg           inj_done_reg;
  wire          inj_take;
  reg  [NG-1:0] inj_flip;

  assign inj_take = inj_pend_reg & cmp_en;

  always @* begin
    inj_pend_next = inj_pend_reg;
    if (inj_take) begin
      inj_pend_next = 1'b0;
    end
    if (ls_inj_arm) begin
      inj_pend_next = 1'b1;
    end
  end

  // One self-test bit per group; a group code past the last group flips
  // nothing.
  integer gi;
  always @* begin
    for (gi = 0; gi < NG; gi = gi + 1) begin
      inj_flip[gi] = inj_take && (inj_grp_reg == gi[GW-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      inj_pend_reg <= 1'b0;
      inj_done_reg <= 1'b0;
    end else begin
      inj_pend_reg <= inj_pend_next;
      inj_done_reg <= inj_take;
    end
  end

  always @(posedge clk) begin
    if (ls_inj_arm) begin
      inj_grp_reg <= ls_inj_grp;
    end
  end

  // ---------------------------------------------------------------------
  // Compare stage: delay line registers and shadow output registers to one
  // mismatch flag per group (XOR, payload qualification, OR tree)
  // ---------------------------------------------------------------------
  wire [ENG_C_W-1:0] eng_c_s;
  wire [ ST_C_W-1:0] st_c_s;
  wire               eng_v;
  reg  [     NG-1:0] diff;

  assign eng_c_s = {shadow_abort_req ^ inj_flip[G_ENG], shadow_cmd_valid};
  assign st_c_s = {
    shadow_ring_cons,
    shadow_ring_state,
    shadow_cp_job_id,
    shadow_cp_job_active,
    shadow_cp_aborting,
    shadow_cp_irq_done,
    shadow_cp_job_begin,
    shadow_cmdq_inj_done,
    shadow_cp_progress,
    shadow_cp_busy ^ inj_flip[G_STATUS]
  };
  // The engine ports share one offer register: its payload is compared
  // while any port of the main copy offers.
  assign eng_v = |eng_c_d[NE-1:0];

  always @* begin
    diff           = {NG{1'b0}};
    diff[G_ENG]    = (|(eng_c_d ^ eng_c_s)) |
        (eng_v & (|(eng_d_d ^ {shadow_cmd_tag, shadow_cmd_desc})));
    diff[G_RD]     = (rd_c_d ^ shadow_cp_rd_valid ^ inj_flip[G_RD]) |
        (rd_c_d & (|(rd_d_d ^ {shadow_cp_rd_len, shadow_cp_rd_addr})));
    diff[G_WR]     = (wr_c_d ^ shadow_cp_wr_valid ^ inj_flip[G_WR]) |
        (wr_c_d & (|(wr_d_d ^
        {shadow_cp_wr_strb, shadow_cp_wr_data, shadow_cp_wr_len, shadow_cp_wr_addr})));
    diff[G_FLT]    = (flt_c_d ^ shadow_flt_valid ^ inj_flip[G_FLT]) |
        (flt_c_d & (|(flt_d_d ^ {shadow_flt_info, shadow_flt_job, shadow_flt_src})));
    diff[G_STATUS] = |(st_c_d ^ st_c_s);
  end

  reg [NG-1:0] mm_reg;
  reg [   7:0] mm_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      mm_reg <= {NG{1'b0}};
    end else begin
      mm_reg <= cmp_en ? diff : {NG{1'b0}};
    end
  end

  // Job of the compared cycle: the main copy's cp_job_id from the delay line.
  always @(posedge clk) begin
    if (|diff) begin
      mm_job_reg <= st_c_d[ST_JOB_LSB+:8];
    end
  end

  // ---------------------------------------------------------------------
  // Event stage: one event per run of mismatching cycles
  // ---------------------------------------------------------------------
  reg           run_reg;
  reg           ev_valid_reg;
  reg  [   7:0] ev_job_reg;
  reg  [IW-1:0] ev_info_reg;
  wire          mm_any;
  wire          ev_start;
  reg  [GW-1:0] first_grp;
  reg  [IW-1:0] ev_info;

  assign mm_any   = |mm_reg;
  assign ev_start = mm_any & ~run_reg;

  // Lowest mismatching group: the descending loop leaves the lowest one.
  integer g;
  always @* begin
    first_grp = {GW{1'b0}};
    for (g = NG - 1; g >= 0; g = g - 1) begin
      if (mm_reg[g]) begin
        first_grp = g[GW-1:0];
      end
    end
  end

  always @* begin
    ev_info                               = {IW{1'b0}};
    ev_info[INFO_GRP_LSB+:GW]             = first_grp;
    ev_info[INFO_MASK_LSB+:NG]            = mm_reg;
  end

  always @(posedge clk) begin
    if (rst) begin
      run_reg      <= 1'b0;
      ev_valid_reg <= 1'b0;
    end else begin
      run_reg      <= mm_any;
      ev_valid_reg <= ev_start;
    end
  end

  always @(posedge clk) begin
    if (ev_start) begin
      ev_job_reg  <= mm_job_reg;
      ev_info_reg <= ev_info;
    end
  end

  assign flt_valid   = ev_valid_reg;
  assign flt_src     = `NH_FLT_LOCKSTEP;
  assign flt_job     = ev_job_reg;
  assign flt_info    = ev_info_reg;
  assign ls_inj_done = inj_done_reg;

endmodule

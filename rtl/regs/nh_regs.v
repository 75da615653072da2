// nh_regs: register port, register file and fault manager of Nuthatch-NPU.
// nh_axil_slave (clk_reg) takes AXI4-Lite accesses one at a time,
// nh_reg_bridge carries each through nh_cdc_req_ack into the core domain,
// nh_regfile holds the registers and forwards the fault block to
// nh_fault_mgr, which takes the fault event ports and runs the watchdogs.
// Latency: about 3 clk_reg + 3 clk cycles to cross, 3 clk cycles in the
// register file, 3 clk_reg cycles back; an access takes about 8 clk_reg
// cycles at 100 MHz against 400 MHz. Watchdog expiry to irq_fault: 5 clk
// cycles. fault_fatal is flt_fatal registered once more.
// Handshakes: AXI4-Lite on s_axil_*; core-domain signals as in the unit
// interface specification (levels and one-cycle pulses).
// Both resets must be asserted together (see nh_cdc_req_ack).
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_regs #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer AXI_DATA_W = 256,
    parameter integer SPAD_KB    = 512,
    parameter integer SPAD_BANKS = 16,
    parameter integer RD_BURSTS  = 16,
    parameter integer WR_BURSTS  = 8,
    parameter integer SEL_CMPS   = 8,
    parameter integer VEC_LANES  = 32,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    parameter integer FLT_PORTS  = 5,
    // Scratchpad byte address bits (derived; checked in nh_regfile)
    parameter integer SPAD_BADDR_W = $clog2(SPAD_KB * 1024),
    // 1: the command processor is a lockstep pair (LS_INJ)
    parameter integer CP_LOCKSTEP  = 1
) (
    // Core clock and reset
    input  wire                                 clk,
    input  wire                                 rst,
    // Register clock and reset
    input  wire                                 clk_reg,
    input  wire                                 rst_reg,
    // AXI4-Lite register port (clk_reg)
    input  wire [          `NH_REG_ADDR_W-1:0]  s_axil_awaddr,
    input  wire [                         2:0]  s_axil_awprot,
    input  wire                                 s_axil_awvalid,
    output wire                                 s_axil_awready,
    input  wire [                        31:0]  s_axil_wdata,
    input  wire [                         3:0]  s_axil_wstrb,
    input  wire                                 s_axil_wvalid,
    output wire                                 s_axil_wready,
    output wire [                         1:0]  s_axil_bresp,
    output wire                                 s_axil_bvalid,
    input  wire                                 s_axil_bready,
    input  wire [          `NH_REG_ADDR_W-1:0]  s_axil_araddr,
    input  wire [                         2:0]  s_axil_arprot,
    input  wire                                 s_axil_arvalid,
    output wire                                 s_axil_arready,
    output wire [                        31:0]  s_axil_rdata,
    output wire [                         1:0]  s_axil_rresp,
    output wire                                 s_axil_rvalid,
    input  wire                                 s_axil_rready,
    // Register file to command processor
    output wire                                 ctrl_enable,
    output wire                                 sw_abort,
    output wire [        2*`NH_AXI_ADDR_W-1:0]  ring_base,
    output wire [                        31:0]  ring_size,
    output wire [                        31:0]  ring_prod,
    output wire [                         1:0]  ring_enable,
    output wire [                         1:0]  ring_restart,
    output wire                                 cmdq_inj_arm,
    output wire [                         3:0]  cmdq_inj_word,
    output wire [                         4:0]  cmdq_inj_bit,
    output wire [                        31:0]  quiesce_limit,
    // Command processor to register file
    input  wire [                        31:0]  ring_cons,
    input  wire [                         3:0]  ring_state,
    input  wire                                 cp_busy,
    input  wire                                 cp_job_active,
    input  wire [                         7:0]  cp_job_id,
    input  wire                                 cp_aborting,
    input  wire                                 cp_irq_done,
    input  wire                                 cmdq_inj_done,
    // Checksum fault injection (to the operand sequencer)
    output wire                                 csum_inj_arm,
    output wire                                 csum_inj_tgt,
    output wire [                         4:0]  csum_inj_row,
    output wire [                         4:0]  csum_inj_col,
    output wire [                        31:0]  csum_inj_mask,
    input  wire                                 csum_inj_taken,
    // Lockstep comparator self-test
    output wire ls_inj_arm,
    output wire [`NH_LS_GRP_W-1:0] ls_inj_grp,
    input  wire ls_inj_done,
    // DMA response timer and performance pulses
    output wire [                        31:0]  axi_timeout,
    input  wire                                 axi_rd_beat,
    input  wire                                 axi_wr_beat,
    input  wire                                 axi_ar_stall,
    // Engine activity (NH_ENG_* order, CTRL is the command processor)
    input  wire [             `NH_ENG_NUM-1:0]  eng_busy,
    input  wire [             `NH_ENG_NUM-1:0]  eng_progress,
    // Scratchpad control
    output wire                                 scrub_en,
    output wire [                        23:0]  scrub_interval,
    output wire                                 inj_arm,
    output wire                                 inj_bank_mode,
    output wire                                 inj_double,
    output wire [                         6:0]  inj_bit0,
    output wire [                         6:0]  inj_bit1,
    output wire [                        31:0]  inj_addr,
    output wire [                        11:0]  spad_prio,
    // Keep-list slots: slot 0 byte address (bits 5:0 zero) and log2 slot size
    output wire [                SPAD_BADDR_W-1:0]  kl_base,
    output wire [                         4:0]  kl_shift,
    input  wire                                 inj_done,
    input  wire                                 ecc_sbe,
    input  wire                                 ecc_dbe,
    input  wire                                 spad_init_done,
    // Fault event ports, port p at [p*width +: width]
    input  wire [               FLT_PORTS-1:0]  flt_valid,
    input  wire [     FLT_PORTS*`NH_FLT_W-1:0]  flt_src,
    input  wire [             FLT_PORTS*8-1:0]  flt_job,
    input  wire [               FLT_PORTS-1:0]  flt_no_job,
    input  wire [FLT_PORTS*`NH_FLT_INFO_W-1:0]  flt_info,
    // Fault manager to command processor
    output wire                                 flt_abort,
    output wire                                 flt_fatal,
    // Top-level level outputs
    output wire                                 irq_done,
    output wire                                 irq_fault,
    output wire                                 fault_fatal
);

  localparam integer AW = `NH_REG_ADDR_W;

  // clk_reg side request and response
  wire          axil_req_valid;
  wire          axil_req_ready;
  wire          axil_req_write;
  wire [AW-1:0] axil_req_addr;
  wire [  31:0] axil_req_wdata;
  wire [   3:0] axil_req_wstrb;
  wire          axil_rsp_valid;
  wire [  31:0] axil_rsp_rdata;
  wire          axil_rsp_err;
  // Core side access
  wire          reg_req_valid;
  wire          reg_req_write;
  wire [AW-1:0] reg_req_addr;
  wire [  31:0] reg_req_wdata;
  wire [   3:0] reg_req_wstrb;
  wire          reg_rsp_valid;
  wire [  31:0] reg_rsp_rdata;
  wire          reg_rsp_err;
  // Fault register sub-port
  wire          flt_rg_valid;
  wire          flt_rg_write;
  wire [AW-1:0] flt_rg_addr;
  wire [  31:0] flt_rg_wdata;
  wire [   3:0] flt_rg_wstrb;
  wire [  31:0] flt_rg_rdata;
  wire          flt_rg_err;
  wire          flt_irq;
  reg           fault_fatal_reg;

  nh_axil_slave u_axil_slave (
      .clk           (clk_reg),
      .rst           (rst_reg),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_req_valid   (axil_req_valid),
      .m_req_ready   (axil_req_ready),
      .m_req_write   (axil_req_write),
      .m_req_addr    (axil_req_addr),
      .m_req_wdata   (axil_req_wdata),
      .m_req_wstrb   (axil_req_wstrb),
      .m_rsp_valid   (axil_rsp_valid),
      .m_rsp_rdata   (axil_rsp_rdata),
      .m_rsp_err     (axil_rsp_err)
  );

  nh_reg_bridge u_bridge (
      .clk_reg      (clk_reg),
      .rst_reg      (rst_reg),
      .s_req_valid  (axil_req_valid),
      .s_req_ready  (axil_req_ready),
      .s_req_write  (axil_req_write),
      .s_req_addr   (axil_req_addr),
      .s_req_wdata  (axil_req_wdata),
      .s_req_wstrb  (axil_req_wstrb),
      .s_rsp_valid  (axil_rsp_valid),
      .s_rsp_rdata  (axil_rsp_rdata),
      .s_rsp_err    (axil_rsp_err),
      .clk          (clk),
      .rst          (rst),
      .reg_req_valid(reg_req_valid),
      .reg_req_write(reg_req_write),
      .reg_req_addr (reg_req_addr),
      .reg_req_wdata(reg_req_wdata),
      .reg_req_wstrb(reg_req_wstrb),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp_rdata(reg_rsp_rdata),
      .reg_rsp_err  (reg_rsp_err)
  );

  nh_regfile #(
      .ARRAY_ROWS(ARRAY_ROWS),
      .ARRAY_COLS(ARRAY_COLS),
      .AXI_DATA_W(AXI_DATA_W),
      .SPAD_KB   (SPAD_KB),
      .SPAD_BANKS(SPAD_BANKS),
      .RD_BURSTS (RD_BURSTS),
      .WR_BURSTS (WR_BURSTS),
      .SEL_CMPS  (SEL_CMPS),
      .VEC_LANES (VEC_LANES),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS),
      .SPAD_BADDR_W(SPAD_BADDR_W),
      .CP_LOCKSTEP (CP_LOCKSTEP)
  ) u_regfile (
      .clk           (clk),
      .rst           (rst),
      .reg_req_valid (reg_req_valid),
      .reg_req_write (reg_req_write),
      .reg_req_addr  (reg_req_addr),
      .reg_req_wdata (reg_req_wdata),
      .reg_req_wstrb (reg_req_wstrb),
      .reg_rsp_valid (reg_rsp_valid),
      .reg_rsp_rdata (reg_rsp_rdata),
      .reg_rsp_err   (reg_rsp_err),
      .flt_rg_valid  (flt_rg_valid),
      .flt_rg_write  (flt_rg_write),
      .flt_rg_addr   (flt_rg_addr),
      .flt_rg_wdata  (flt_rg_wdata),
      .flt_rg_wstrb  (flt_rg_wstrb),
      .flt_rg_rdata  (flt_rg_rdata),
      .flt_rg_err    (flt_rg_err),
      .flt_irq       (flt_irq),
      .flt_fatal     (flt_fatal),
      .ctrl_enable   (ctrl_enable),
      .sw_abort      (sw_abort),
      .ring_base     (ring_base),
      .ring_size     (ring_size),
      .ring_prod     (ring_prod),
      .ring_enable   (ring_enable),
      .ring_restart  (ring_restart),
      .cmdq_inj_arm  (cmdq_inj_arm),
      .cmdq_inj_word (cmdq_inj_word),
      .cmdq_inj_bit  (cmdq_inj_bit),
      .quiesce_limit (quiesce_limit),
      .ring_cons     (ring_cons),
      .ring_state    (ring_state),
      .cp_busy       (cp_busy),
      .cp_job_active (cp_job_active),
      .cp_job_id     (cp_job_id),
      .cp_aborting   (cp_aborting),
      .cp_irq_done   (cp_irq_done),
      .cmdq_inj_done (cmdq_inj_done),
      .csum_inj_arm  (csum_inj_arm),
      .csum_inj_tgt  (csum_inj_tgt),
      .csum_inj_row  (csum_inj_row),
      .csum_inj_col  (csum_inj_col),
      .csum_inj_mask (csum_inj_mask),
      .csum_inj_taken(csum_inj_taken),
      .ls_inj_arm(ls_inj_arm),
      .ls_inj_grp(ls_inj_grp),
      .ls_inj_done(ls_inj_done),
      .axi_timeout   (axi_timeout),
      .eng_busy      (eng_busy),
      .axi_rd_beat   (axi_rd_beat),
      .axi_wr_beat   (axi_wr_beat),
      .axi_ar_stall  (axi_ar_stall),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .inj_arm       (inj_arm),
      .inj_bank_mode (inj_bank_mode),
      .inj_double    (inj_double),
      .inj_bit0      (inj_bit0),
      .inj_bit1      (inj_bit1),
      .inj_addr      (inj_addr),
      .spad_prio     (spad_prio),
      .kl_base       (kl_base),
      .kl_shift      (kl_shift),
      .inj_done      (inj_done),
      .ecc_sbe       (ecc_sbe),
      .ecc_dbe       (ecc_dbe),
      .spad_init_done(spad_init_done),
      .irq_done      (irq_done),
      .irq_fault     (irq_fault)
  );

  nh_fault_mgr #(
      .FLT_PORTS(FLT_PORTS),
      .ENG_NUM  (`NH_ENG_NUM)
  ) u_fault_mgr (
      .clk         (clk),
      .rst         (rst),
      .flt_valid   (flt_valid),
      .flt_src     (flt_src),
      .flt_job     (flt_job),
      .flt_no_job  (flt_no_job),
      .flt_info    (flt_info),
      .eng_busy    (eng_busy),
      .eng_progress(eng_progress),
      .cp_job_id   (cp_job_id),
      .rg_valid    (flt_rg_valid),
      .rg_write    (flt_rg_write),
      .rg_addr     (flt_rg_addr),
      .rg_wdata    (flt_rg_wdata),
      .rg_wstrb    (flt_rg_wstrb),
      .rg_rdata    (flt_rg_rdata),
      .rg_err      (flt_rg_err),
      .flt_abort   (flt_abort),
      .flt_fatal   (flt_fatal),
      .flt_irq     (flt_irq)
  );

  // Top-level fatal output: one more register after the fault manager.
  always @(posedge clk) begin
    if (rst) begin
      fault_fatal_reg <= 1'b0;
    end else begin
      fault_fatal_reg <= flt_fatal;
    end
  end

  assign fault_fatal = fault_fatal_reg;

endmodule

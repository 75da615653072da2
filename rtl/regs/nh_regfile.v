// nh_regfile: register file of Nuthatch-NPU in the core domain. Holds every
// register of nh_regs.vh except the fault block (0x100..0x1FC, WDOG_LIMIT),
// which it forwards to nh_fault_mgr on a register sub-port.
// Pipeline: stage 1 registers the request from the bridge and performs the
// write at its end; stage 2 registers the read data (local, or the fault
// manager's); stage 3 registers the response. Unmapped offsets answer with
// reg_rsp_err, and a write to them has no effect; writes to read-only
// registers are ignored. Byte strobes apply to every writable bit. A
// hardware set (IRQ status) wins over a W1C of the same cycle.
// Latency: reg_rsp_valid three cycles after reg_req_valid; a write acts at
// the end of the first. irq_done and irq_fault (IRQ_STATUS AND IRQ_MASK,
// registered) rise in the cycle after the cp_irq_done or flt_irq pulse.
// Handshakes: reg_req_valid and reg_rsp_valid are pulses, one access in
// flight. Every control output is a register; sw_abort, ring_restart,
// inj_arm and cmdq_inj_arm are one-cycle pulses.
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_regfile #(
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
    // Scratchpad byte address bits (derived)
    parameter integer SPAD_BADDR_W = $clog2(SPAD_KB * 1024),
    // 1: the command processor is a lockstep pair (LS_INJ)
    parameter integer CP_LOCKSTEP  = 1
) (
    // Clock and reset
    input  wire                         clk,
    input  wire                         rst,
    // Register access from the bridge
    input  wire                         reg_req_valid,
    input  wire                         reg_req_write,
    input  wire [   `NH_REG_ADDR_W-1:0] reg_req_addr,
    input  wire [                 31:0] reg_req_wdata,
    input  wire [                  3:0] reg_req_wstrb,
    output wire                         reg_rsp_valid,
    output wire [                 31:0] reg_rsp_rdata,
    output wire                         reg_rsp_err,
    // Register sub-port to the fault manager
    output wire                         flt_rg_valid,
    output wire                         flt_rg_write,
    output wire [   `NH_REG_ADDR_W-1:0] flt_rg_addr,
    output wire [                 31:0] flt_rg_wdata,
    output wire [                  3:0] flt_rg_wstrb,
    input  wire [                 31:0] flt_rg_rdata,
    input  wire                         flt_rg_err,
    input  wire                         flt_irq,
    input  wire                         flt_fatal,
    // Command processor control
    output wire                         ctrl_enable,
    output wire                         sw_abort,
    output wire [ 2*`NH_AXI_ADDR_W-1:0] ring_base,
    output wire [                 31:0] ring_size,
    output wire [                 31:0] ring_prod,
    output wire [                  1:0] ring_enable,
    output wire [                  1:0] ring_restart,
    output wire                         cmdq_inj_arm,
    output wire [                  3:0] cmdq_inj_word,
    output wire [                  4:0] cmdq_inj_bit,
    output wire [                 31:0] quiesce_limit,
    // Command processor status
    input  wire [                 31:0] ring_cons,
    input  wire [                  3:0] ring_state,
    input  wire                         cp_busy,
    input  wire                         cp_job_active,
    input  wire [                  7:0] cp_job_id,
    input  wire                         cp_aborting,
    input  wire                         cp_irq_done,
    input  wire                         cmdq_inj_done,
    // Checksum fault injection (to the operand sequencer)
    output wire                         csum_inj_arm,
    output wire                         csum_inj_tgt,
    output wire [                  4:0] csum_inj_row,
    output wire [                  4:0] csum_inj_col,
    output wire [                 31:0] csum_inj_mask,
    input  wire                         csum_inj_taken,
    // Lockstep comparator self-test
    output wire ls_inj_arm,
    output wire [`NH_LS_GRP_W-1:0] ls_inj_grp,
    input  wire ls_inj_done,
    // DMA response timer
    output wire [                 31:0] axi_timeout,
    // Performance events
    input  wire [      `NH_ENG_NUM-1:0] eng_busy,
    input  wire                         axi_rd_beat,
    input  wire                         axi_wr_beat,
    input  wire                         axi_ar_stall,
    // Scratchpad control and status
    output wire                         scrub_en,
    output wire [                 23:0] scrub_interval,
    output wire                         inj_arm,
    output wire                         inj_bank_mode,
    output wire                         inj_double,
    output wire [                  6:0] inj_bit0,
    output wire [                  6:0] inj_bit1,
    output wire [                 31:0] inj_addr,
    output wire [                 11:0] spad_prio,
    // Keep-list slots: slot 0 byte address (bits 5:0 zero) and log2 slot size
    output wire [     SPAD_BADDR_W-1:0] kl_base,
    output wire [                  4:0] kl_shift,
    input  wire                         inj_done,
    input  wire                         ecc_sbe,
    input  wire                         ecc_dbe,
    input  wire                         spad_init_done,
    // Interrupts
    output wire                         irq_done,
    output wire                         irq_fault
);

  localparam integer AW = `NH_REG_ADDR_W;
  localparam integer RINGS = 2;
  // IRQ bits
  localparam integer IRQ_DONE = 0;
  localparam integer IRQ_FAULT = 1;
  localparam integer IRQ_W = 2;
  // Field positions
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_ABORT = 1;
  localparam integer RING_CTRL_ENABLE = 0;
  localparam integer RING_CTRL_RESTART = 1;
  localparam integer RING_BASE_LSB = 6;
  localparam integer RING_IDX_W = 16;
  localparam integer PERF_CLEAR = 0;
  localparam integer STATUS_INIT_DONE = 0;
  localparam integer STATUS_BUSY = 1;
  localparam integer STATUS_FATAL = 2;
  localparam integer STATUS_ABORTING = 3;
  localparam integer STATUS_JOB_LSB = 8;
  localparam integer STATUS_JOB_W = 8;
  localparam integer STATUS_JOB_ACTIVE = 16;
  localparam integer RING_BASE_HI_W = `NH_AXI_ADDR_W - 32;
  localparam integer RING_STATE_W = 2;
  // Offsets derived from nh_regs.vh
  localparam [AW-1:0] RING1 = `NH_REG_RING0 + `NH_REG_RING_STRIDE;
  localparam integer PERF_BUSY_SPAN_LOG2 = $clog2(4 * `NH_ENG_NUM);
  // Configuration readback
  localparam [31:0] CFG0_VALUE = {ARRAY_COLS[15:0], ARRAY_ROWS[15:0]};
  localparam [31:0] CFG1_VALUE = {SPAD_KB[15:0], AXI_DATA_W[15:0]};
  localparam [31:0] CFG2_VALUE = {SEL_CMPS[7:0], WR_BURSTS[7:0], RD_BURSTS[7:0], SPAD_BANKS[7:0]};
  localparam [31:0] CFG3_VALUE = {MAX_TOKENS[15:0], MAX_HEADS[7:0], VEC_LANES[7:0]};

  generate
    if (ARRAY_ROWS < 1 || ARRAY_ROWS > 65535 || ARRAY_COLS < 1 || ARRAY_COLS > 65535 ||
        AXI_DATA_W < 64 || AXI_DATA_W > 65535 || SPAD_KB < 1 || SPAD_KB > 65535 ||
        SPAD_BANKS < 1 || SPAD_BANKS > 255 || RD_BURSTS < 1 || RD_BURSTS > 255 ||
        WR_BURSTS < 1 || WR_BURSTS > 255 || SEL_CMPS < 1 || SEL_CMPS > 255 ||
        VEC_LANES < 1 || VEC_LANES > 255 || MAX_TOKENS < 1 || MAX_TOKENS > 65535 ||
        MAX_HEADS < 1 || MAX_HEADS > 255) begin : g_check_params
      $fatal(1, "nh_regfile: a configuration parameter does not fit its CFG field");
    end
    if (SPAD_BADDR_W != $clog2(SPAD_KB * 1024)) begin : g_check_baddr_w
      $fatal(1, "nh_regfile: SPAD_BADDR_W must be the scratchpad byte address width");
    end
  endgenerate

  integer r;

  // -------------------------------------------------------------------------
  // Stage 1: registered request and write decode
  // -------------------------------------------------------------------------
  reg           s1_valid_reg;
  reg           s1_write_reg;
  reg  [AW-1:0] s1_addr_reg;
  reg  [  31:0] s1_wdata_reg;
  reg  [   3:0] s1_wstrb_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= reg_req_valid;
    end
  end

  always @(posedge clk) begin
    if (reg_req_valid) begin
      s1_write_reg <= reg_req_write;
      s1_addr_reg  <= reg_req_addr;
      s1_wdata_reg <= reg_req_wdata;
      s1_wstrb_reg <= reg_req_wstrb;
    end
  end

  wire [AW-1:0] word_addr;
  wire          unused_addr_lsb;
  wire [  31:0] wmask;
  wire [  31:0] wbits;
  wire          wr;
  wire          in_fault;

  // Bits 1:0 of the byte offset are ignored.
  assign word_addr       = {s1_addr_reg[AW-1:2], 2'b00};
  assign unused_addr_lsb = ^s1_addr_reg[1:0];
  assign wmask = {{8{s1_wstrb_reg[3]}}, {8{s1_wstrb_reg[2]}}, {8{s1_wstrb_reg[1]}},
                  {8{s1_wstrb_reg[0]}}};
  assign wbits = s1_wdata_reg & wmask;
  assign wr = s1_valid_reg & s1_write_reg;
  // Fault block: FLT_STATUS up to WDOG_LIMIT inclusive.
  assign in_fault = (word_addr >= `NH_REG_FLT_STATUS) && (word_addr <= `NH_REG_WDOG_LIMIT);

  assign flt_rg_valid = s1_valid_reg & in_fault;
  assign flt_rg_write = s1_write_reg;
  assign flt_rg_addr  = s1_addr_reg;
  assign flt_rg_wdata = s1_wdata_reg;
  assign flt_rg_wstrb = s1_wstrb_reg;

  // Write strobes of the local registers
  wire             wr_ctrl;
  wire             wr_irq_status;
  wire             wr_irq_mask;
  wire             wr_axi_timeout;
  wire             wr_quiesce;
  wire             wr_perf_ctrl;
  reg  [RINGS-1:0] wr_ring_base_lo;
  reg  [RINGS-1:0] wr_ring_base_hi;
  reg  [RINGS-1:0] wr_ring_size;
  reg  [RINGS-1:0] wr_ring_prod;
  reg  [RINGS-1:0] wr_ring_ctrl;
  reg  [ AW-1:0]   ring_addr      [0:RINGS-1];

  assign wr_ctrl        = wr && (word_addr == `NH_REG_CTRL);
  assign wr_irq_status  = wr && (word_addr == `NH_REG_IRQ_STATUS);
  assign wr_irq_mask    = wr && (word_addr == `NH_REG_IRQ_MASK);
  assign wr_axi_timeout = wr && (word_addr == `NH_REG_AXI_TIMEOUT);
  assign wr_quiesce     = wr && (word_addr == `NH_REG_QUIESCE_LIMIT);
  assign wr_perf_ctrl   = wr && (word_addr == `NH_REG_PERF_CTRL);

  always @* begin
    ring_addr[0] = `NH_REG_RING0;
    ring_addr[1] = RING1;
    for (r = 0; r < RINGS; r = r + 1) begin
      wr_ring_base_lo[r] = wr && (word_addr == ring_addr[r] + `NH_RING_BASE_LO);
      wr_ring_base_hi[r] = wr && (word_addr == ring_addr[r] + `NH_RING_BASE_HI);
      wr_ring_size[r]    = wr && (word_addr == ring_addr[r] + `NH_RING_SIZE);
      wr_ring_prod[r]    = wr && (word_addr == ring_addr[r] + `NH_RING_PROD);
      wr_ring_ctrl[r]    = wr && (word_addr == ring_addr[r] + `NH_RING_CTRL);
    end
  end

  // -------------------------------------------------------------------------
  // Control registers
  // -------------------------------------------------------------------------
  reg                               ctrl_enable_reg;
  reg                               ctrl_enable_next;
  reg                               sw_abort_reg;
  reg                               sw_abort_next;
  reg  [31-RING_BASE_LSB:0]         ring_base_lo_reg [0:RINGS-1];
  reg  [31-RING_BASE_LSB:0]         ring_base_lo_next[0:RINGS-1];
  reg  [ RING_BASE_HI_W-1:0]        ring_base_hi_reg [0:RINGS-1];
  reg  [ RING_BASE_HI_W-1:0]        ring_base_hi_next[0:RINGS-1];
  reg  [     RING_IDX_W-1:0]        ring_size_reg    [0:RINGS-1];
  reg  [     RING_IDX_W-1:0]        ring_size_next   [0:RINGS-1];
  reg  [     RING_IDX_W-1:0]        ring_prod_reg    [0:RINGS-1];
  reg  [     RING_IDX_W-1:0]        ring_prod_next   [0:RINGS-1];
  reg  [          RINGS-1:0]        ring_enable_reg;
  reg  [          RINGS-1:0]        ring_enable_next;
  reg  [          RINGS-1:0]        ring_restart_reg;
  reg  [          RINGS-1:0]        ring_restart_next;
  reg  [               31:0]        axi_timeout_reg;
  reg  [               31:0]        axi_timeout_next;
  reg  [               31:0]        quiesce_limit_reg;
  reg  [               31:0]        quiesce_limit_next;

  always @* begin
    for (r = 0; r < RINGS; r = r + 1) begin
      ring_base_lo_next[r] = ring_base_lo_reg[r];
      ring_base_hi_next[r] = ring_base_hi_reg[r];
      ring_size_next[r]    = ring_size_reg[r];
      ring_prod_next[r]    = ring_prod_reg[r];
      ring_enable_next[r]  = ring_enable_reg[r];
      ring_restart_next[r] = 1'b0;
      if (wr_ring_base_lo[r]) begin
        ring_base_lo_next[r] = (ring_base_lo_reg[r] & ~wmask[31:RING_BASE_LSB]) |
            wbits[31:RING_BASE_LSB];
      end
      if (wr_ring_base_hi[r]) begin
        ring_base_hi_next[r] = (ring_base_hi_reg[r] & ~wmask[RING_BASE_HI_W-1:0]) |
            wbits[RING_BASE_HI_W-1:0];
      end
      if (wr_ring_size[r]) begin
        ring_size_next[r] = (ring_size_reg[r] & ~wmask[RING_IDX_W-1:0]) | wbits[RING_IDX_W-1:0];
      end
      if (wr_ring_prod[r]) begin
        ring_prod_next[r] = (ring_prod_reg[r] & ~wmask[RING_IDX_W-1:0]) | wbits[RING_IDX_W-1:0];
      end
      if (wr_ring_ctrl[r] && wmask[RING_CTRL_ENABLE]) begin
        ring_enable_next[r] = wbits[RING_CTRL_ENABLE];
      end
      if (wr_ring_ctrl[r]) begin
        ring_restart_next[r] = wbits[RING_CTRL_RESTART];
      end
    end
  end

  always @(posedge clk) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      if (rst) begin
        ring_base_lo_reg[r] <= {(32 - RING_BASE_LSB) {1'b0}};
        ring_base_hi_reg[r] <= {RING_BASE_HI_W{1'b0}};
        ring_size_reg[r]    <= {RING_IDX_W{1'b0}};
        ring_prod_reg[r]    <= {RING_IDX_W{1'b0}};
      end else begin
        ring_base_lo_reg[r] <= ring_base_lo_next[r];
        ring_base_hi_reg[r] <= ring_base_hi_next[r];
        ring_size_reg[r]    <= ring_size_next[r];
        ring_prod_reg[r]    <= ring_prod_next[r];
      end
    end
  end

  // CTRL: enable is RW; abort is a one-cycle pulse in the next cycle.
  always @* begin
    ctrl_enable_next = ctrl_enable_reg;
    sw_abort_next    = wr_ctrl && wbits[CTRL_ABORT];
    if (wr_ctrl && wmask[CTRL_ENABLE]) begin
      ctrl_enable_next = wbits[CTRL_ENABLE];
    end
  end

  // Timer limits
  always @* begin
    axi_timeout_next   = axi_timeout_reg;
    quiesce_limit_next = quiesce_limit_reg;
    if (wr_axi_timeout) begin
      axi_timeout_next = (axi_timeout_reg & ~wmask) | wbits;
    end
    if (wr_quiesce) begin
      quiesce_limit_next = (quiesce_limit_reg & ~wmask) | wbits;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ctrl_enable_reg   <= 1'b0;
      sw_abort_reg      <= 1'b0;
      ring_enable_reg   <= {RINGS{1'b0}};
      ring_restart_reg  <= {RINGS{1'b0}};
      axi_timeout_reg   <= 32'd0;
      quiesce_limit_reg <= 32'd0;
    end else begin
      ctrl_enable_reg   <= ctrl_enable_next;
      sw_abort_reg      <= sw_abort_next;
      ring_enable_reg   <= ring_enable_next;
      ring_restart_reg  <= ring_restart_next;
      axi_timeout_reg   <= axi_timeout_next;
      quiesce_limit_reg <= quiesce_limit_next;
    end
  end

  // -------------------------------------------------------------------------
  // Interrupts: sticky status bits, mask, registered outputs
  // -------------------------------------------------------------------------
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_status_next;
  reg [IRQ_W-1:0] irq_mask_reg;
  reg [IRQ_W-1:0] irq_mask_next;
  reg [IRQ_W-1:0] irq_set;
  reg             irq_done_reg;
  reg             irq_fault_reg;

  always @* begin
    irq_set            = {IRQ_W{1'b0}};
    irq_set[IRQ_DONE]  = cp_irq_done;
    irq_set[IRQ_FAULT] = flt_irq;
    irq_status_next       = irq_status_reg;
    if (wr_irq_status) begin
      irq_status_next = irq_status_next & ~wbits[IRQ_W-1:0];
    end
    irq_status_next = irq_status_next | irq_set;
  end

  always @* begin
    irq_mask_next = irq_mask_reg;
    if (wr_irq_mask) begin
      irq_mask_next = (irq_mask_reg & ~wmask[IRQ_W-1:0]) | wbits[IRQ_W-1:0];
    end
  end

  // The outputs take the next state, so an event reaches its line in the
  // cycle after its pulse.
  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg   <= {IRQ_W{1'b0}};
      irq_mask_reg  <= {IRQ_W{1'b0}};
      irq_done_reg  <= 1'b0;
      irq_fault_reg <= 1'b0;
    end else begin
      irq_status_reg   <= irq_status_next;
      irq_mask_reg  <= irq_mask_next;
      irq_done_reg  <= irq_status_next[IRQ_DONE] & irq_mask_next[IRQ_DONE];
      irq_fault_reg <= irq_status_next[IRQ_FAULT] & irq_mask_next[IRQ_FAULT];
    end
  end

  // -------------------------------------------------------------------------
  // Scratchpad control, ECC counters and command queue injection
  // -------------------------------------------------------------------------
  wire        inj_rd_hit;
  wire [31:0] inj_rd_data;

  nh_reg_inj #(
      .SPAD_BADDR_W(SPAD_BADDR_W),
      .CP_LOCKSTEP (CP_LOCKSTEP)
  ) u_reg_inj (
      .clk           (clk),
      .rst           (rst),
      .wr            (wr),
      .word_addr     (word_addr),
      .wmask         (wmask),
      .wbits         (wbits),
      .rd_hit        (inj_rd_hit),
      .rd_data       (inj_rd_data),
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
      .cmdq_inj_arm  (cmdq_inj_arm),
      .cmdq_inj_word (cmdq_inj_word),
      .cmdq_inj_bit  (cmdq_inj_bit),
      .cmdq_inj_done (cmdq_inj_done),
      .csum_inj_arm  (csum_inj_arm),
      .csum_inj_tgt  (csum_inj_tgt),
      .csum_inj_row  (csum_inj_row),
      .csum_inj_col  (csum_inj_col),
      .csum_inj_mask (csum_inj_mask),
      .csum_inj_taken(csum_inj_taken),
      .ls_inj_arm(ls_inj_arm),
      .ls_inj_grp(ls_inj_grp),
      .ls_inj_done(ls_inj_done)
  );

  // -------------------------------------------------------------------------
  // Performance counters
  // -------------------------------------------------------------------------
  wire [`NH_ENG_NUM*32-1:0] perf_busy_cnt;
  wire [              31:0] perf_rd_cnt;
  wire [              31:0] perf_wr_cnt;
  wire [              31:0] perf_stall_cnt;
  wire [              31:0] perf_cycle_cnt;

  nh_perf_cnt #(
      .ENG_NUM(`NH_ENG_NUM)
  ) u_perf_cnt (
      .clk         (clk),
      .rst         (rst),
      .clear       (wr_perf_ctrl && wbits[PERF_CLEAR]),
      .eng_busy    (eng_busy),
      .axi_rd_beat (axi_rd_beat),
      .axi_wr_beat (axi_wr_beat),
      .axi_ar_stall(axi_ar_stall),
      .busy_cnt    (perf_busy_cnt),
      .axi_rd_cnt  (perf_rd_cnt),
      .axi_wr_cnt  (perf_wr_cnt),
      .ar_stall_cnt(perf_stall_cnt),
      .cycle_cnt   (perf_cycle_cnt)
  );

  // -------------------------------------------------------------------------
  // Read mux (stage 1 to stage 2) and response (stage 3)
  // -------------------------------------------------------------------------
  reg  [  31:0] rd_data;
  reg           rd_err;
  reg  [  31:0] ring_rd_data;
  reg           ring_rd_hit;
  wire [AW-1:0] busy_off;
  wire          in_busy;
  wire          unused_busy_off_lsb;

  assign busy_off = word_addr - `NH_REG_PERF_BUSY0;
  assign in_busy = (word_addr >= `NH_REG_PERF_BUSY0) &&
      (busy_off[AW-1:PERF_BUSY_SPAN_LOG2] == {(AW - PERF_BUSY_SPAN_LOG2) {1'b0}}) &&
      (busy_off[PERF_BUSY_SPAN_LOG2-1:2] < `NH_ENG_NUM);
  assign unused_busy_off_lsb = ^busy_off[1:0];

  always @* begin
    ring_rd_data = 32'd0;
    ring_rd_hit  = 1'b0;
    for (r = 0; r < RINGS; r = r + 1) begin
      if (word_addr == ring_addr[r] + `NH_RING_BASE_LO) begin
        ring_rd_hit  = 1'b1;
        ring_rd_data = {ring_base_lo_reg[r], {RING_BASE_LSB{1'b0}}};
      end
      if (word_addr == ring_addr[r] + `NH_RING_BASE_HI) begin
        ring_rd_hit                        = 1'b1;
        ring_rd_data[RING_BASE_HI_W-1:0] = ring_base_hi_reg[r];
      end
      if (word_addr == ring_addr[r] + `NH_RING_SIZE) begin
        ring_rd_hit                    = 1'b1;
        ring_rd_data[RING_IDX_W-1:0] = ring_size_reg[r];
      end
      if (word_addr == ring_addr[r] + `NH_RING_PROD) begin
        ring_rd_hit                    = 1'b1;
        ring_rd_data[RING_IDX_W-1:0] = ring_prod_reg[r];
      end
      if (word_addr == ring_addr[r] + `NH_RING_CONS) begin
        ring_rd_hit                    = 1'b1;
        ring_rd_data[RING_IDX_W-1:0] = ring_cons[r*RING_IDX_W+:RING_IDX_W];
      end
      if (word_addr == ring_addr[r] + `NH_RING_STATE) begin
        ring_rd_hit                      = 1'b1;
        ring_rd_data[RING_STATE_W-1:0] = ring_state[r*RING_STATE_W+:RING_STATE_W];
      end
      if (word_addr == ring_addr[r] + `NH_RING_CTRL) begin
        ring_rd_hit                      = 1'b1;
        ring_rd_data[RING_CTRL_ENABLE] = ring_enable_reg[r];
      end
    end
  end

  always @* begin
    rd_data = 32'd0;
    rd_err  = 1'b0;
    if (ring_rd_hit) begin
      rd_data = ring_rd_data;
    end else if (inj_rd_hit) begin
      rd_data = inj_rd_data;
    end else if (in_busy) begin
      rd_data = perf_busy_cnt[busy_off[PERF_BUSY_SPAN_LOG2-1:2]*32+:32];
    end else begin
      case (word_addr)
        `NH_REG_ID:            rd_data = `NH_ID_VALUE;
        `NH_REG_VERSION:       rd_data = `NH_VERSION_VALUE;
        `NH_REG_CFG0:          rd_data = CFG0_VALUE;
        `NH_REG_CFG1:          rd_data = CFG1_VALUE;
        `NH_REG_CFG2:          rd_data = CFG2_VALUE;
        `NH_REG_CFG3:          rd_data = CFG3_VALUE;
        `NH_REG_CTRL:          rd_data[CTRL_ENABLE] = ctrl_enable_reg;
        `NH_REG_STATUS: begin
          rd_data[STATUS_INIT_DONE]       = spad_init_done;
          rd_data[STATUS_BUSY]            = cp_busy;
          rd_data[STATUS_FATAL]           = flt_fatal;
          rd_data[STATUS_ABORTING]        = cp_aborting;
          rd_data[STATUS_JOB_LSB+:STATUS_JOB_W] = cp_job_id;
          rd_data[STATUS_JOB_ACTIVE]      = cp_job_active;
        end
        `NH_REG_IRQ_STATUS:    rd_data[IRQ_W-1:0] = irq_status_reg;
        `NH_REG_IRQ_MASK:      rd_data[IRQ_W-1:0] = irq_mask_reg;
        `NH_REG_IRQ_RAW:       rd_data[IRQ_W-1:0] = irq_status_reg;
        `NH_REG_AXI_TIMEOUT:   rd_data = axi_timeout_reg;
        `NH_REG_QUIESCE_LIMIT: rd_data = quiesce_limit_reg;
        `NH_REG_PERF_AXI_RD:   rd_data = perf_rd_cnt;
        `NH_REG_PERF_AXI_WR:   rd_data = perf_wr_cnt;
        `NH_REG_PERF_AR_STALL: rd_data = perf_stall_cnt;
        `NH_REG_PERF_CYCLES:   rd_data = perf_cycle_cnt;
        `NH_REG_PERF_CTRL:     rd_data = 32'd0;
        default:               rd_err = 1'b1;
      endcase
    end
  end

  reg        s2_valid_reg;
  reg        s2_fault_reg;
  reg [31:0] s2_rdata_reg;
  reg        s2_err_reg;
  reg        rsp_valid_reg;
  reg [31:0] rsp_rdata_reg;
  reg        rsp_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg  <= 1'b0;
      rsp_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg  <= s1_valid_reg;
      rsp_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_fault_reg <= in_fault;
      s2_rdata_reg <= rd_data;
      s2_err_reg   <= rd_err;
    end
  end

  // The fault manager's read data is registered there, aligned with stage 2.
  always @(posedge clk) begin
    if (s2_valid_reg) begin
      rsp_rdata_reg <= s2_fault_reg ? flt_rg_rdata : s2_rdata_reg;
      rsp_err_reg   <= s2_fault_reg ? flt_rg_err : s2_err_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  assign reg_rsp_valid = rsp_valid_reg;
  assign reg_rsp_rdata = rsp_rdata_reg;
  assign reg_rsp_err   = rsp_err_reg;

  assign ctrl_enable   = ctrl_enable_reg;
  assign sw_abort      = sw_abort_reg;
  assign ring_base     = {ring_base_hi_reg[1], ring_base_lo_reg[1], {RING_BASE_LSB{1'b0}},
                          ring_base_hi_reg[0], ring_base_lo_reg[0], {RING_BASE_LSB{1'b0}}};
  assign ring_size     = {ring_size_reg[1], ring_size_reg[0]};
  assign ring_prod     = {ring_prod_reg[1], ring_prod_reg[0]};
  assign ring_enable   = ring_enable_reg;
  assign ring_restart  = ring_restart_reg;
  assign quiesce_limit = quiesce_limit_reg;
  assign axi_timeout   = axi_timeout_reg;

  assign irq_done  = irq_done_reg;
  assign irq_fault = irq_fault_reg;

endmodule

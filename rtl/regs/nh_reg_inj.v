// nh_reg_inj: scratchpad ECC, scrubber, error injection, arbitration,
// keep-list slot, command queue parity injection, checksum fault injection
// and lockstep self-test registers (SCRUB_CTRL, INJ_CTRL, INJ_ADDR,
// ECC_SBE_COUNT, ECC_DBE_COUNT, SPAD_PRIO, KL_BASE, KL_SHIFT, CMDQ_INJ,
// CSUM_INJ, CSUM_INJ_MASK, LS_INJ), a register group of nh_regfile. KL_SHIFT is
// clamped to NH_KL_SHIFT_MIN..NH_KL_SHIFT_MAX when written.
// Latency: writes come from stage 1 of nh_regfile (word address, byte-lane
// mask and masked data) and take effect at the end of that cycle; rd_hit and
// rd_data are combinational from the word address for the read mux.
// Arm bits: a write of 1 sends one pulse (inj_arm, cmdq_inj_arm, ls_inj_arm,
// the last only with CP_LOCKSTEP 1) in the next cycle and sets the bit; the
// done pulse of the target clears it; an arm in the same cycle as a done
// stays armed. CSUM_INJ's arm is a level
// (csum_inj_arm) that the operand sequencer takes at the start of the next
// INT8 tile; its csum_inj_taken pulse clears it. The ECC counters count the
// ecc_sbe and ecc_dbe pulses and saturate at all ones.
// Handshakes: none (pulses and levels).
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_reg_inj #(
    // Scratchpad byte address bits (kl_base width)
    parameter integer SPAD_BADDR_W = 19,
    // 1: the command processor is a lockstep pair (LS_INJ bit 31)
    parameter integer CP_LOCKSTEP  = 1
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Register access from nh_regfile stage 1
    input  wire                      wr,
    input  wire [`NH_REG_ADDR_W-1:0] word_addr,
    input  wire [              31:0] wmask,
    input  wire [              31:0] wbits,
    output reg                       rd_hit,
    output reg  [              31:0] rd_data,
    // Scratchpad control and status
    output wire                      scrub_en,
    output wire [              23:0] scrub_interval,
    output wire                      inj_arm,
    output wire                      inj_bank_mode,
    output wire                      inj_double,
    output wire [               6:0] inj_bit0,
    output wire [               6:0] inj_bit1,
    output wire [              31:0] inj_addr,
    output wire [              11:0] spad_prio,
    // Keep-list slots: slot 0 byte address (bits 5:0 zero) and log2 slot size
    output wire [  SPAD_BADDR_W-1:0] kl_base,
    output wire [               4:0] kl_shift,
    input  wire                      inj_done,
    input  wire                      ecc_sbe,
    input  wire                      ecc_dbe,
    // Command queue parity injection
    output wire                      cmdq_inj_arm,
    output wire [               3:0] cmdq_inj_word,
    output wire [               4:0] cmdq_inj_bit,
    input  wire                      cmdq_inj_done,
    // Checksum fault injection
    output wire                      csum_inj_arm,
    output wire                      csum_inj_tgt,
    output wire [               4:0] csum_inj_row,
    output wire [               4:0] csum_inj_col,
    output wire [              31:0] csum_inj_mask,
    input  wire                      csum_inj_taken,
    // Lockstep comparator self-test
    output wire                      ls_inj_arm,
    output wire [  `NH_LS_GRP_W-1:0] ls_inj_grp,
    input  wire                      ls_inj_done
);

  // Field positions
  localparam integer INJ_ARM = 0;
  localparam integer INJ_BANK = 1;
  localparam integer INJ_DOUBLE = 2;
  localparam integer INJ_BIT0_LSB = 8;
  localparam integer INJ_BIT1_LSB = 16;
  localparam integer INJ_BIT_W = 7;
  localparam integer SCRUB_EN = 0;
  localparam integer SCRUB_INT_LSB = 8;
  localparam integer SCRUB_INT_W = 24;
  localparam integer CMDQ_ARM = 0;
  localparam integer CMDQ_BIT_LSB = 8;
  localparam integer CMDQ_BIT_W = 5;
  localparam integer CMDQ_WORD_LSB = 16;
  localparam integer CMDQ_WORD_W = 4;
  localparam integer CSUM_ARM = 0;
  localparam integer CSUM_TGT = 1;
  localparam integer CSUM_ROW_LSB = 8;
  localparam integer CSUM_COL_LSB = 16;
  localparam integer CSUM_PE_W = 5;
  localparam integer LS_ARM = 0;
  localparam integer LS_GRP_LSB = 8;
  localparam integer LS_GRP_W = `NH_LS_GRP_W;
  localparam integer LS_PRESENT = 31;
  // SPAD_PRIO: one priority field per scratchpad client (NH_SC_*).
  localparam integer SC_NUM = 6;
  localparam integer SC_PRIO_W = 2;
  localparam integer PRIO_W = SC_NUM * SC_PRIO_W;
  localparam [31:0] CNT_MAX = 32'hFFFF_FFFF;
  // KL_BASE holds bits 31:6 (read back as written); KL_SHIFT bits 4:0.
  localparam integer KL_BASE_LSB = 6;
  localparam integer KL_BASE_W = 32 - KL_BASE_LSB;
  localparam integer KL_SHIFT_W = 5;
  localparam [KL_SHIFT_W-1:0] KL_SHIFT_MIN = `NH_KL_SHIFT_MIN;
  localparam [KL_SHIFT_W-1:0] KL_SHIFT_MAX = `NH_KL_SHIFT_MAX;
  // Reset priority levels per client (the scrubber's field stays 0).
  localparam [PRIO_W-1:0] PRIO_DMA = 2;
  localparam [PRIO_W-1:0] PRIO_OPA = 3;
  localparam [PRIO_W-1:0] PRIO_OPB = 3;
  localparam [PRIO_W-1:0] PRIO_VEC = 2;
  localparam [PRIO_W-1:0] PRIO_SEL = 1;
  localparam [PRIO_W-1:0] PRIO_RESET = (PRIO_DMA << (SC_PRIO_W * `NH_SC_DMA)) |
      (PRIO_OPA << (SC_PRIO_W * `NH_SC_OPA)) | (PRIO_OPB << (SC_PRIO_W * `NH_SC_OPB)) |
      (PRIO_VEC << (SC_PRIO_W * `NH_SC_VEC)) | (PRIO_SEL << (SC_PRIO_W * `NH_SC_SEL));

  generate
    if (SPAD_BADDR_W <= KL_BASE_LSB || SPAD_BADDR_W > 32) begin : g_bad_baddr_w
      $fatal(1, "nh_reg_inj: SPAD_BADDR_W must be 7..32");
    end
    if (CP_LOCKSTEP != 0 && CP_LOCKSTEP != 1) begin : g_bad_lockstep
      $fatal(1, "nh_reg_inj: CP_LOCKSTEP must be 0 or 1");
    end
  endgenerate

  wire wr_scrub;
  wire wr_inj_ctrl;
  wire wr_inj_addr;
  wire wr_spad_prio;
  wire wr_cmdq_inj;
  wire wr_kl_base;
  wire wr_kl_shift;
  wire wr_csum_inj;
  wire wr_csum_mask;
  wire wr_ls_inj;

  assign wr_scrub     = wr && (word_addr == `NH_REG_SCRUB_CTRL);
  assign wr_inj_ctrl  = wr && (word_addr == `NH_REG_INJ_CTRL);
  assign wr_inj_addr  = wr && (word_addr == `NH_REG_INJ_ADDR);
  assign wr_spad_prio = wr && (word_addr == `NH_REG_SPAD_PRIO);
  assign wr_cmdq_inj  = wr && (word_addr == `NH_REG_CMDQ_INJ);
  assign wr_kl_base   = wr && (word_addr == `NH_REG_KL_BASE);
  assign wr_kl_shift  = wr && (word_addr == `NH_REG_KL_SHIFT);
  assign wr_csum_inj  = wr && (word_addr == `NH_REG_CSUM_INJ);
  assign wr_csum_mask = wr && (word_addr == `NH_REG_CSUM_INJ_MASK);
  assign wr_ls_inj    = wr && (word_addr == `NH_REG_LS_INJ);

  reg                   scrub_en_reg;
  reg                   scrub_en_next;
  reg [SCRUB_INT_W-1:0] scrub_interval_reg;
  reg [SCRUB_INT_W-1:0] scrub_interval_next;
  reg                   inj_armed_reg;
  reg                   inj_armed_next;
  reg                   inj_arm_reg;
  reg                   inj_bank_reg;
  reg                   inj_bank_next;
  reg                   inj_double_reg;
  reg                   inj_double_next;
  reg [  INJ_BIT_W-1:0] inj_bit0_reg;
  reg [  INJ_BIT_W-1:0] inj_bit0_next;
  reg [  INJ_BIT_W-1:0] inj_bit1_reg;
  reg [  INJ_BIT_W-1:0] inj_bit1_next;
  reg [           31:0] inj_addr_reg;
  reg [           31:0] inj_addr_next;
  reg [     PRIO_W-1:0] spad_prio_reg;
  reg [     PRIO_W-1:0] spad_prio_next;
  reg [           31:0] ecc_sbe_cnt_reg;
  reg [           31:0] ecc_sbe_cnt_next;
  reg [           31:0] ecc_dbe_cnt_reg;
  reg [           31:0] ecc_dbe_cnt_next;
  reg                   cmdq_armed_reg;
  reg                   cmdq_armed_next;
  reg                   cmdq_arm_reg;
  reg [ CMDQ_BIT_W-1:0] cmdq_bit_reg;
  reg [ CMDQ_BIT_W-1:0] cmdq_bit_next;
  reg [CMDQ_WORD_W-1:0] cmdq_word_reg;
  reg [CMDQ_WORD_W-1:0] cmdq_word_next;
  reg [  KL_BASE_W-1:0] kl_base_reg;
  reg [  KL_BASE_W-1:0] kl_base_next;
  reg [ KL_SHIFT_W-1:0] kl_shift_reg;
  reg [ KL_SHIFT_W-1:0] kl_shift_next;
  wire [KL_SHIFT_W-1:0] kl_shift_wr;
  reg                   csum_armed_reg;
  reg                   csum_armed_next;
  reg                   csum_tgt_reg;
  reg                   csum_tgt_next;
  reg [  CSUM_PE_W-1:0] csum_row_reg;
  reg [  CSUM_PE_W-1:0] csum_row_next;
  reg [  CSUM_PE_W-1:0] csum_col_reg;
  reg [  CSUM_PE_W-1:0] csum_col_next;
  reg [           31:0] csum_mask_reg;
  reg [           31:0] csum_mask_next;
  wire                  inj_arm_set;
  wire                  cmdq_arm_set;
  wire                  csum_arm_set;
  reg                   ls_armed_reg;
  reg                   ls_armed_next;
  reg                   ls_arm_reg;
  reg [   LS_GRP_W-1:0] ls_grp_reg;
  reg [   LS_GRP_W-1:0] ls_grp_next;
  wire                  ls_arm_set;

  assign inj_arm_set  = wr_inj_ctrl && wbits[INJ_ARM];
  assign cmdq_arm_set = wr_cmdq_inj && wbits[CMDQ_ARM];
  assign csum_arm_set = wr_csum_inj && wbits[CSUM_ARM];
  // Without the pair nothing would answer the arm, so it is not taken.
  assign ls_arm_set   = wr_ls_inj && wbits[LS_ARM] && (CP_LOCKSTEP != 0);

  // LS_INJ: the group (byte lane 1) and the arm flag; an arm in the cycle
  // of the comparator's done stays armed.
  always @* begin
    ls_grp_next   = ls_grp_reg;
    ls_armed_next = ls_armed_reg;
    if (wr_ls_inj && wmask[LS_GRP_LSB]) begin
      ls_grp_next = wbits[LS_GRP_LSB+:LS_GRP_W];
    end
    if (ls_arm_set) begin
      ls_armed_next = 1'b1;
    end else if (ls_inj_done) begin
      ls_armed_next = 1'b0;
    end
  end

  // CSUM_INJ fields and mask. The target shares byte lane 0 with the arm.
  always @* begin
    csum_tgt_next  = csum_tgt_reg;
    csum_row_next  = csum_row_reg;
    csum_col_next  = csum_col_reg;
    csum_mask_next = csum_mask_reg;
    if (wr_csum_inj && wmask[CSUM_TGT]) begin
      csum_tgt_next = wbits[CSUM_TGT];
    end
    if (wr_csum_inj && wmask[CSUM_ROW_LSB]) begin
      csum_row_next = wbits[CSUM_ROW_LSB+:CSUM_PE_W];
    end
    if (wr_csum_inj && wmask[CSUM_COL_LSB]) begin
      csum_col_next = wbits[CSUM_COL_LSB+:CSUM_PE_W];
    end
    if (wr_csum_mask) begin
      csum_mask_next = (csum_mask_reg & ~wmask) | wbits;
    end
  end

  // The arm stays set until the sequencer takes it; an arm written in the
  // cycle of a take arms the next tile.
  always @* begin
    csum_armed_next = csum_armed_reg;
    if (csum_arm_set) begin
      csum_armed_next = 1'b1;
    end else if (csum_inj_taken) begin
      csum_armed_next = 1'b0;
    end
  end

  // Fields: each byte lane is written only with its strobe.
  always @* begin
    scrub_en_next       = scrub_en_reg;
    scrub_interval_next = scrub_interval_reg;
    if (wr_scrub && wmask[SCRUB_EN]) begin
      scrub_en_next = wbits[SCRUB_EN];
    end
    if (wr_scrub) begin
      scrub_interval_next = (scrub_interval_reg & ~wmask[SCRUB_INT_LSB+:SCRUB_INT_W]) |
          wbits[SCRUB_INT_LSB+:SCRUB_INT_W];
    end
  end

  // INJ_CTRL fields; the bank and double bits share byte lane 0.
  always @* begin
    inj_bank_next   = inj_bank_reg;
    inj_double_next = inj_double_reg;
    inj_bit0_next   = inj_bit0_reg;
    inj_bit1_next   = inj_bit1_reg;
    if (wr_inj_ctrl && wmask[INJ_BANK]) begin
      inj_bank_next   = wbits[INJ_BANK];
      inj_double_next = wbits[INJ_DOUBLE];
    end
    if (wr_inj_ctrl && wmask[INJ_BIT0_LSB]) begin
      inj_bit0_next = wbits[INJ_BIT0_LSB+:INJ_BIT_W];
    end
    if (wr_inj_ctrl && wmask[INJ_BIT1_LSB]) begin
      inj_bit1_next = wbits[INJ_BIT1_LSB+:INJ_BIT_W];
    end
  end

  always @* begin
    inj_addr_next  = inj_addr_reg;
    spad_prio_next = spad_prio_reg;
    if (wr_inj_addr) begin
      inj_addr_next = (inj_addr_reg & ~wmask) | wbits;
    end
    if (wr_spad_prio) begin
      spad_prio_next = (spad_prio_reg & ~wmask[PRIO_W-1:0]) | wbits[PRIO_W-1:0];
    end
  end

  always @* begin
    cmdq_bit_next  = cmdq_bit_reg;
    cmdq_word_next = cmdq_word_reg;
    if (wr_cmdq_inj && wmask[CMDQ_BIT_LSB]) begin
      cmdq_bit_next = wbits[CMDQ_BIT_LSB+:CMDQ_BIT_W];
    end
    if (wr_cmdq_inj && wmask[CMDQ_WORD_LSB]) begin
      cmdq_word_next = wbits[CMDQ_WORD_LSB+:CMDQ_WORD_W];
    end
  end

  // Keep-list slot registers. A KL_SHIFT write outside the legal range stores
  // the nearest limit, so the slot address logic never sees an illegal size.
  assign kl_shift_wr = (wbits[KL_SHIFT_W-1:0] < KL_SHIFT_MIN) ? KL_SHIFT_MIN :
      (wbits[KL_SHIFT_W-1:0] > KL_SHIFT_MAX) ? KL_SHIFT_MAX : wbits[KL_SHIFT_W-1:0];

  always @* begin
    kl_base_next  = kl_base_reg;
    kl_shift_next = kl_shift_reg;
    if (wr_kl_base) begin
      kl_base_next = (kl_base_reg & ~wmask[31:KL_BASE_LSB]) | wbits[31:KL_BASE_LSB];
    end
    if (wr_kl_shift && wmask[0]) begin
      kl_shift_next = kl_shift_wr;
    end
  end

  // Arm flags: an arm in the same cycle as the done of the previous
  // injection stays armed.
  always @* begin
    inj_armed_next  = inj_armed_reg;
    cmdq_armed_next = cmdq_armed_reg;
    if (inj_arm_set) begin
      inj_armed_next = 1'b1;
    end else if (inj_done) begin
      inj_armed_next = 1'b0;
    end
    if (cmdq_arm_set) begin
      cmdq_armed_next = 1'b1;
    end else if (cmdq_inj_done) begin
      cmdq_armed_next = 1'b0;
    end
  end

  // ECC error counters, saturating.
  always @* begin
    ecc_sbe_cnt_next = ecc_sbe_cnt_reg;
    ecc_dbe_cnt_next = ecc_dbe_cnt_reg;
    if (ecc_sbe && ecc_sbe_cnt_reg != CNT_MAX) begin
      ecc_sbe_cnt_next = ecc_sbe_cnt_reg + 32'd1;
    end
    if (ecc_dbe && ecc_dbe_cnt_reg != CNT_MAX) begin
      ecc_dbe_cnt_next = ecc_dbe_cnt_reg + 32'd1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      scrub_en_reg       <= 1'b0;
      scrub_interval_reg <= {SCRUB_INT_W{1'b0}};
      inj_bank_reg       <= 1'b0;
      inj_double_reg     <= 1'b0;
      inj_bit0_reg       <= {INJ_BIT_W{1'b0}};
      inj_bit1_reg       <= {INJ_BIT_W{1'b0}};
      inj_addr_reg       <= 32'd0;
      spad_prio_reg      <= PRIO_RESET;
      cmdq_bit_reg       <= {CMDQ_BIT_W{1'b0}};
      cmdq_word_reg      <= {CMDQ_WORD_W{1'b0}};
      kl_base_reg        <= {KL_BASE_W{1'b0}};
      kl_shift_reg       <= KL_SHIFT_MIN;
      inj_armed_reg      <= 1'b0;
      inj_arm_reg        <= 1'b0;
      cmdq_armed_reg     <= 1'b0;
      cmdq_arm_reg       <= 1'b0;
      csum_armed_reg     <= 1'b0;
      csum_tgt_reg       <= 1'b0;
      csum_row_reg       <= {CSUM_PE_W{1'b0}};
      csum_col_reg       <= {CSUM_PE_W{1'b0}};
      csum_mask_reg      <= 32'd0;
      ls_armed_reg       <= 1'b0;
      ls_arm_reg         <= 1'b0;
      ls_grp_reg         <= {LS_GRP_W{1'b0}};
      ecc_sbe_cnt_reg    <= 32'd0;
      ecc_dbe_cnt_reg    <= 32'd0;
    end else begin
      scrub_en_reg       <= scrub_en_next;
      scrub_interval_reg <= scrub_interval_next;
      inj_bank_reg       <= inj_bank_next;
      inj_double_reg     <= inj_double_next;
      inj_bit0_reg       <= inj_bit0_next;
      inj_bit1_reg       <= inj_bit1_next;
      inj_addr_reg       <= inj_addr_next;
      spad_prio_reg      <= spad_prio_next;
      cmdq_bit_reg       <= cmdq_bit_next;
      cmdq_word_reg      <= cmdq_word_next;
      kl_base_reg        <= kl_base_next;
      kl_shift_reg       <= kl_shift_next;
      inj_armed_reg      <= inj_armed_next;
      inj_arm_reg        <= inj_arm_set;
      cmdq_armed_reg     <= cmdq_armed_next;
      cmdq_arm_reg       <= cmdq_arm_set;
      csum_armed_reg     <= csum_armed_next;
      csum_tgt_reg       <= csum_tgt_next;
      csum_row_reg       <= csum_row_next;
      csum_col_reg       <= csum_col_next;
      csum_mask_reg      <= csum_mask_next;
      ls_armed_reg       <= ls_armed_next;
      ls_arm_reg         <= ls_arm_set;
      ls_grp_reg         <= ls_grp_next;
      ecc_sbe_cnt_reg    <= ecc_sbe_cnt_next;
      ecc_dbe_cnt_reg    <= ecc_dbe_cnt_next;
    end
  end

  // Read values
  always @* begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (word_addr)
      `NH_REG_SCRUB_CTRL: begin
        rd_data[SCRUB_EN]                   = scrub_en_reg;
        rd_data[SCRUB_INT_LSB+:SCRUB_INT_W] = scrub_interval_reg;
      end
      `NH_REG_INJ_CTRL: begin
        rd_data[INJ_ARM]                 = inj_armed_reg;
        rd_data[INJ_BANK]                = inj_bank_reg;
        rd_data[INJ_DOUBLE]              = inj_double_reg;
        rd_data[INJ_BIT0_LSB+:INJ_BIT_W] = inj_bit0_reg;
        rd_data[INJ_BIT1_LSB+:INJ_BIT_W] = inj_bit1_reg;
      end
      `NH_REG_INJ_ADDR:      rd_data = inj_addr_reg;
      `NH_REG_ECC_SBE_COUNT: rd_data = ecc_sbe_cnt_reg;
      `NH_REG_ECC_DBE_COUNT: rd_data = ecc_dbe_cnt_reg;
      `NH_REG_SPAD_PRIO:     rd_data[PRIO_W-1:0] = spad_prio_reg;
      `NH_REG_KL_BASE:       rd_data[31:KL_BASE_LSB] = kl_base_reg;
      `NH_REG_KL_SHIFT:      rd_data[KL_SHIFT_W-1:0] = kl_shift_reg;
      `NH_REG_CMDQ_INJ: begin
        rd_data[CMDQ_ARM]                   = cmdq_armed_reg;
        rd_data[CMDQ_BIT_LSB+:CMDQ_BIT_W]   = cmdq_bit_reg;
        rd_data[CMDQ_WORD_LSB+:CMDQ_WORD_W] = cmdq_word_reg;
      end
      `NH_REG_CSUM_INJ: begin
        rd_data[CSUM_ARM]                 = csum_armed_reg;
        rd_data[CSUM_TGT]                 = csum_tgt_reg;
        rd_data[CSUM_ROW_LSB+:CSUM_PE_W]  = csum_row_reg;
        rd_data[CSUM_COL_LSB+:CSUM_PE_W]  = csum_col_reg;
      end
      `NH_REG_CSUM_INJ_MASK: rd_data = csum_mask_reg;
      `NH_REG_LS_INJ: begin
        rd_data[LS_ARM]                 = ls_armed_reg;
        rd_data[LS_GRP_LSB+:LS_GRP_W]   = ls_grp_reg;
        rd_data[LS_PRESENT]             = (CP_LOCKSTEP != 0);
      end
      default:               rd_hit = 1'b0;
    endcase
  end

  assign scrub_en       = scrub_en_reg;
  assign scrub_interval = scrub_interval_reg;
  assign inj_arm        = inj_arm_reg;
  assign inj_bank_mode  = inj_bank_reg;
  assign inj_double     = inj_double_reg;
  assign inj_bit0       = inj_bit0_reg;
  assign inj_bit1       = inj_bit1_reg;
  assign inj_addr       = inj_addr_reg;
  assign spad_prio      = spad_prio_reg;
  assign kl_base        = {kl_base_reg[SPAD_BADDR_W-KL_BASE_LSB-1:0], {KL_BASE_LSB{1'b0}}};
  assign kl_shift       = kl_shift_reg;
  assign cmdq_inj_arm   = cmdq_arm_reg;
  assign cmdq_inj_word  = cmdq_word_reg;
  assign cmdq_inj_bit   = cmdq_bit_reg;
  assign csum_inj_arm   = csum_armed_reg;
  assign csum_inj_tgt   = csum_tgt_reg;
  assign csum_inj_row   = csum_row_reg;
  assign csum_inj_col   = csum_col_reg;
  assign csum_inj_mask  = csum_mask_reg;
  assign ls_inj_arm     = ls_arm_reg;
  assign ls_inj_grp     = ls_grp_reg;

endmodule

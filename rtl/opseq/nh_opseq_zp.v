// nh_opseq_zp: B zero-point prefetch on the parameter lane of the OPB client.
// Function: walks the column blocks of a command (n0 = 0, COLS, .. < N, the
// tile loop's order) and for each reads word 1 of the parameter record of
// every column (byte 1 of that word is zb(n)) on its own scratchpad lane
// into the next-block register, which the emitter copies at the block's
// first k-step (zb_take). The lane reads only in a cycle in which no operand
// lane requests the same bank (with equal client priorities the arbiter
// could otherwise delay an operand slot: a bubble at the array edge). The
// reads of block j+1 start in the cycle after block j has taken its zero
// points, in the bank cycles the operand lanes leave free. With a column
// head mask (hm_n) the blocks of pruned heads are passed without a read; a
// command without output rows (zero_rows) reads nothing. INT4 (i4): blocks
// of 2*COLS channels, 4-bit zero points. BF16 or FP8 (fp_in): a block with a
// nonzero byte 9 in a record raises zb_err instead of zb_full.
// Latency: first read in the cycle after start; one read per cycle while
// the bank is free; zb_full NH_SPAD_RD_LAT cycles after a block's last grant.
// Handshakes: start (pulse, with the command's fields stable); zb_full or
// zb_err is a level until zb_take or the flush; the lane follows the
// scratchpad client rules (a request not granted may change; responses have
// no back-pressure and are written on arrival).
`include "nh_defs.vh"

module nh_opseq_zp #(
    parameter integer COLS       = 16,
    parameter integer BA_W       = 19,
    parameter integer SPAD_BANKS = 16,
    parameter integer OPD_LANES  = 6
) (
    // Clock, reset and abort flush
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        flush,
    // Command: start of the tile loop, parameter table address, N
    input  wire                        start,
    input  wire [            BA_W-1:0] p_base,
    input  wire [                15:0] dim_n,
    input  wire                        i4,
    input  wire                        fp_in,
    input  wire                        zero_rows,
    // Kept heads that hold columns (heads 0..15)
    input  wire                        hm_n,
    input  wire [                15:0] hmask,
    input  wire [                15:0] head_n,
    // Operand lane requests of this cycle (A and B sides)
    input  wire [       OPD_LANES-1:0] opd_req_valid,
    input  wire [OPD_LANES*(BA_W-3)-1:0] opd_req_addr,
    // Parameter lane of the OPB client
    output wire                        req_valid,
    input  wire                        req_ready,
    output wire [          BA_W-4:0]   req_addr,
    input  wire                        rsp_valid,
    input  wire [              63:0]   rsp_rdata,
    input  wire                        rsp_poison,
    // Zero points of the next column block
    output wire [          COLS*8-1:0] zb_next,
    output wire                        zb_full,
    output wire                        zb_err,
    input  wire                        zb_take,
    // Status
    output wire                        poison_valid,
    output wire [            BA_W-1:0] poison_addr,
    output wire                        idle,
    output wire                        outstanding,
    output wire                        progress
);

  localparam integer WA_W = BA_W - 3;
  // Column index and count of a block: up to 2*COLS channels (INT4)
  localparam integer CB_W = $clog2(COLS) + 1;
  localparam integer CCNT_W = $clog2(COLS + 1) + 1;
  localparam integer BANK_W = $clog2(SPAD_BANKS);
  localparam integer DL = `NH_SPAD_RD_LAT;
  // Parameter records are 16 bytes: two words per column; zb is in word 1.
  localparam [WA_W-1:0] REC_WORDS = 2;
  localparam integer SKIP_WORDS_I = 2 * COLS;
  localparam [WA_W-1:0] SKIP_WORDS = SKIP_WORDS_I[WA_W-1:0];
  localparam [BA_W-1:0] ZP_WORD_OFF = 8;
  localparam [15:0] COLS16 = COLS[15:0];
  localparam [CCNT_W-1:0] COLS_C = COLS[CCNT_W-1:0];
  // States
  localparam [1:0] Z_IDLE = 2'd0;
  localparam [1:0] Z_ISSUE = 2'd1;
  localparam [1:0] Z_WAIT = 2'd2;
  localparam [1:0] Z_FULL = 2'd3;

  generate
    if (COLS < 4 || (COLS & (COLS - 1)) != 0 || SPAD_BANKS < 2 ||
        (SPAD_BANKS & (SPAD_BANKS - 1)) != 0 || WA_W < 2 * BANK_W || OPD_LANES < 1 ||
        `NH_SPAD_RD_LAT < 2) begin : g_check_params
      $fatal(1, "nh_opseq_zp: COLS and SPAD_BANKS powers of two, word address of 2 bank fields");
    end
  endgenerate

  reg  [       1:0] state_reg;
  reg  [       1:0] state_next;
  // Head of the next block to read and its first column within the head
  reg  [       4:0] head_reg;
  reg  [      15:0] cih_reg;
  wire [      15:0] cih_step;
  wire              head_end;
  wire              kept;
  wire              skip;
  wire              step;
  reg  [  WA_W-1:0] addr_reg;
  reg  [  WA_W-1:0] base_reg;
  reg  [      15:0] nleft_reg;
  reg  [  CB_W-1:0] col_reg;
  reg  [CCNT_W-1:0] cols_reg;
  reg  [CCNT_W-1:0] rcv_reg;
  reg  [    DL-1:0] dl_v_reg;
  // A BF16 record of the block has a nonzero B zero point
  reg               err_reg;
  wire              bad_zp;
  reg  [  CB_W-1:0] dl_col_reg [0:DL-1];
  reg  [   7:0]     zb_reg     [0:COLS-1];
  wire              block_go;
  wire              more;
  wire              launch;
  wire              last_issue;
  wire              arrive;
  wire              last_arrive;
  wire              conflict;
  wire [BANK_W-1:0] bank;
  wire [CB_W-1:0]   arr_col;
  wire [      15:0] blk_n;

  // Bank of a word address: its low bank field XOR the next one (the
  // scratchpad's mapping); the function takes the two low fields.
  function [BANK_W-1:0] bank_of;
    input [2*BANK_W-1:0] a;
    begin
      bank_of = a[BANK_W-1:0] ^ a[2*BANK_W-1:BANK_W];
    end
  endfunction

  assign bank = bank_of(addr_reg[2*BANK_W-1:0]);

  genvar l;
  generate
    wire [OPD_LANES-1:0] lane_hit;
    for (l = 0; l < OPD_LANES; l = l + 1) begin : g_hit
      assign lane_hit[l] = opd_req_valid[l] & (bank_of(opd_req_addr[l*WA_W+:2*BANK_W]) == bank);
    end
    assign conflict = |lane_hit;
  endgenerate

  // A block's reads start with the command and after each take while
  // columns remain.
  assign more        = (nleft_reg != 16'd0);
  assign block_go    = ((state_reg == Z_IDLE) | ((state_reg == Z_FULL) & zb_take)) & more &
      kept & ~start & ~flush;
  // A pruned head's block is passed in the idle state, without a read.
  assign skip        = (state_reg == Z_IDLE) & more & ~kept & ~start & ~flush;
  assign step        = block_go | skip;
  // Channels per block: COLS, or 2*COLS with INT4 weights
  assign blk_n       = i4 ? {COLS16[14:0], 1'b0} : COLS16;
  assign cih_step    = cih_reg + blk_n;
  assign head_end    = (cih_step == head_n);
  assign kept        = ~hm_n | head_reg[4] | hmask[head_reg[3:0]];
  assign req_valid   = (state_reg == Z_ISSUE) & ~conflict & ~flush;
  assign launch      = req_valid & req_ready;
  assign last_issue  = launch & ({1'b0, col_reg} == cols_reg - 1'b1);
  assign arrive      = dl_v_reg[DL-1] & ~flush;
  assign arr_col     = dl_col_reg[DL-1];
  assign last_arrive = arrive & (rcv_reg == cols_reg - 1'b1);

  // Issue, responses, full until the emitter takes the set, then the next
  // block or idle after the last one.
  always @* begin
    state_next = state_reg;
    case (state_reg)
      Z_IDLE: begin
        if (block_go) begin
          state_next = Z_ISSUE;
        end
      end
      Z_ISSUE: begin
        if (last_issue) begin
          state_next = Z_WAIT;
        end
      end
      Z_WAIT: begin
        if (last_arrive) begin
          state_next = Z_FULL;
        end
      end
      default: begin
        if (zb_take) begin
          state_next = (more && kept) ? Z_ISSUE : Z_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      state_reg <= Z_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    if (rst || flush || block_go) begin
      rcv_reg <= {CCNT_W{1'b0}};
    end else if (arrive) begin
      rcv_reg <= rcv_reg + 1'b1;
    end
  end

  // Block walk: N - n0 columns remain; a block takes min(COLS, N - n0).
  // Word 1 of record n is two words after that of record n-1, and only the
  // last block has fewer than COLS columns, so the word address runs on
  // from block to block.
  // BF16 and FP8 operands have no zero points: record byte 9 must be zero. The
  // block's set is then not given to the emitter (zb_err instead of
  // zb_full), which holds the block's first tile. A word that arrives
  // poisoned is not checked (its bytes are not data; its poison is reported).
  assign bad_zp = arrive & fp_in & ~rsp_poison & (rsp_rdata[15:8] != 8'd0);

  always @(posedge clk) begin
    if (rst || flush || block_go) begin
      err_reg <= 1'b0;
    end else if (bad_zp) begin
      err_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      nleft_reg <= 16'd0;
    end else if (start) begin
      nleft_reg <= zero_rows ? 16'd0 : dim_n;
    end else if (step) begin
      nleft_reg <= (nleft_reg > blk_n) ? nleft_reg - blk_n : 16'd0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      head_reg <= 5'd0;
      cih_reg  <= 16'd0;
    end else if (step) begin
      head_reg <= (head_end && !head_reg[4]) ? head_reg + 5'd1 : head_reg;
      cih_reg  <= head_end ? 16'd0 : cih_step;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      addr_reg <= p_base[BA_W-1:3] + ZP_WORD_OFF[BA_W-1:3];
    end else if (launch) begin
      addr_reg <= addr_reg + REC_WORDS;
    end else if (skip) begin
      addr_reg <= addr_reg + (SKIP_WORDS << i4);
    end
  end

  always @(posedge clk) begin
    if (block_go) begin
      base_reg <= addr_reg;
      col_reg  <= {CB_W{1'b0}};
      cols_reg <= (nleft_reg > blk_n) ? (COLS_C << i4) : nleft_reg[CCNT_W-1:0];
    end else if (launch) begin
      col_reg <= col_reg + 1'b1;
    end
  end

  // Latency tracking: a read granted in cycle t returns in t +
  // NH_SPAD_RD_LAT. An abort does not clear the valids, so quiesce waits for
  // every outstanding read; responses during the abort are dropped.
  integer i;
  always @(posedge clk) begin
    if (rst) begin
      dl_v_reg <= {DL{1'b0}};
    end else begin
      dl_v_reg <= {dl_v_reg[DL-2:0], launch};
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      dl_col_reg[0] <= col_reg;
    end
    for (i = 1; i < DL; i = i + 1) begin
      if (dl_v_reg[i-1]) begin
        dl_col_reg[i] <= dl_col_reg[i-1];
      end
    end
  end

  // Zero point zb(n) is byte 9 of the record: byte 1 of its second word.
  // Columns past the block's column count are not read; the emitter masks them.
  // INT4: channel j of the block writes bits 3:0 of the byte into nibble j
  // (byte j/2 of the register).
  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : g_zb
      localparam [CB_W-1:0] CI = c;
      localparam [CB_W-2:0] PI = c;
      wire pk_hit = arrive & i4 & (arr_col[CB_W-1:1] == PI);
      always @(posedge clk) begin
        if (arrive && !i4 && arr_col == CI) begin
          zb_reg[c] <= rsp_rdata[15:8];
        end else if (pk_hit && !arr_col[0]) begin
          zb_reg[c][3:0] <= rsp_rdata[11:8];
        end else if (pk_hit && arr_col[0]) begin
          zb_reg[c][7:4] <= rsp_rdata[11:8];
        end
      end
      assign zb_next[c*8+:8] = zb_reg[c];
    end
  endgenerate

  assign zb_full      = (state_reg == Z_FULL) & ~err_reg;
  assign zb_err       = (state_reg == Z_FULL) & err_reg;
  assign req_addr     = addr_reg;
  assign poison_valid = arrive & rsp_poison;
  assign poison_addr  = {base_reg + {{(WA_W - CB_W - 1) {1'b0}}, arr_col, 1'b0}, 3'b000};
  assign idle         = (state_reg == Z_IDLE) & ~(|dl_v_reg);
  assign outstanding  = |dl_v_reg;
  assign progress     = launch;

  // rsp_valid is implied by the latency tracking (the checker compares
  // them); only the bank fields of the operand lanes' addresses matter.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = rsp_valid ^ (^rsp_rdata[63:16]) ^ (^rsp_rdata[7:0]) ^ (^opd_req_addr) ^
      (^p_base[2:0]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// nh_opseq_klhdr: keep-list header read of the operand sequencer. For an
// ARRAY command with KL_EN and KL_TOKENS or KL_HEADS it reads word 0 of
// keep-list slot KL_SLOT (COUNT, HEAD_MASK) during the command's setup, on
// OPA lane 0 (no operand read of the command exists yet), checks COUNT
// against the descriptor's output row count (MATMUL M, CONV/DWCONV
// BATCH*OH*OW by two shift-and-add products, OH*OW then times BATCH) and,
// for a MATMUL head mask on the columns (HM_N), builds the mask of kept
// heads that hold output columns (16 cycles: h*HEAD_N < N by accumulation),
// the only column mask the tile loop and the zero-point lane see; for a
// head mask on K (HM_K), in the same 16 cycles, the mask of kept heads that
// hold K terms (h*HEAD_K < K, in the k loop's units: bytes for BF16).
// A GROUPED MATMUL with KL_HEADS takes the mask as one head per output
// column (hm_g).
// Latency: acceptance to the read request 2 cycles; the response
// NH_SPAD_RD_LAT cycles after the grant; done 1 cycle after the response
// (MATMUL) or after the products (at most 34 cycles after acceptance).
// Handshakes: rd_valid/rd_ready on lane 0 (held until granted); rsp_mine
// marks the lane-0 response of the read; done is a level until the next
// acceptance; poison_valid is a pulse. flush (abort) returns to idle and a
// late response is still recognized (inflight) and dropped.
`include "nh_defs.vh"

module nh_opseq_klhdr #(
    parameter integer BA_W = 19
) (
    // Clock, reset and abort flush
    input  wire            clk,
    input  wire            rst,
    input  wire            flush,
    // Command acceptance and its fields
    input  wire            accept,
    input  wire            cmd_err,
    input  wire [    31:0] d_w1,
    input  wire            conv,
    input  wire [    15:0] dim_m,
    input  wire [    15:0] dim_batch,
    input  wire [    15:0] dim_oh,
    input  wire [    15:0] dim_ow,
    input  wire [    15:0] dim_n,
    input  wire            d_hm_n,
    input  wire [    15:0] d_head_n,
    input  wire            d_hm_k,
    input  wire [    15:0] d_head_k,
    input  wire            d_grouped,
    input  wire            bf16,
    input  wire [    15:0] dim_k,
    // Keep-list slot location (registers KL_BASE, KL_SHIFT)
    input  wire [BA_W-1:0] kl_base,
    input  wire [     4:0] kl_shift,
    // Header word read on OPA lane 0
    output wire            rd_valid,
    input  wire            rd_ready,
    output wire [BA_W-4:0] rd_addr,
    input  wire            rsp_valid,
    input  wire [    31:0] rsp_data,
    input  wire            rsp_poison,
    output wire            rsp_mine,
    output wire            inflight,
    // Result
    output wire            done,
    output wire            tokens,
    output wire [    15:0] count,
    output wire            hm_n,
    output wire [    15:0] hmask,
    output wire [    15:0] nmask,
    output wire [    15:0] head_n,
    output wire            hm_k,
    output wire [    16:0] head_kw,
    output wire [    15:0] kmask,
    output wire            k_tail,
    output wire            hm_g,
    output wire            zero_rows,
    output wire            count_err,
    output wire            poison_valid,
    output wire [BA_W-1:0] poison_addr
);

  localparam integer RD_LAT = `NH_SPAD_RD_LAT;
  // Header read states
  localparam [2:0] K_IDLE = 3'd0;
  localparam [2:0] K_ADDR = 3'd1;
  localparam [2:0] K_REQ = 3'd2;
  localparam [2:0] K_WAIT = 3'd3;
  localparam [2:0] K_M1 = 3'd4;
  localparam [2:0] K_M2 = 3'd5;
  localparam [2:0] K_DONE = 3'd6;
  localparam [2:0] K_HM = 3'd7;

  generate
    if (BA_W < 8 || BA_W > 32) begin : g_check_params
      $fatal(1, "nh_opseq_klhdr: BA_W must be 8..32");
    end
  endgenerate

  reg  [     2:0] state_reg;
  reg  [     2:0] state_next;
  reg             tokens_reg;
  reg  [     3:0] slot_reg;
  reg  [     4:0] shift_reg;
  reg  [BA_W-1:0] base_reg;
  reg  [BA_W-1:0] addr_reg;
  reg  [    15:0] count_reg;
  reg             poison_reg;
  reg             err_reg;
  reg             err_next;
  reg  [RD_LAT-1:0] flight_reg;
  wire [    31:0] slot_off;
  wire            d_tokens;
  wire            d_read;
  reg             hm_n_reg;
  reg  [    15:0] hmask_reg;
  reg  [    15:0] head_n_reg;
  reg  [    19:0] hm_acc_reg;
  reg  [     3:0] hm_h_reg;
  reg  [    15:0] nmask_reg;
  wire            rd_hs;
  wire            got;
  wire            m1_done;
  wire            m2_done;
  wire [    31:0] p_ohow;
  wire [    31:0] p_rows;
  reg             m2_start_reg;
  wire            hm_none;
  reg             hm_k_reg;
  reg  [    15:0] head_k_reg;
  reg  [    16:0] head_kw_reg;
  reg  [    20:0] hk_acc_reg;
  reg  [    15:0] kmask_reg;
  reg             hm_g_reg;

  // A reader of the slot: KL_EN with KL_TOKENS or KL_HEADS (other
  // combinations are descriptor errors of the command checks).
  assign d_tokens = d_w1[`NH_HDR_KL_EN] & d_w1[`NH_HDR_KL_TOKENS];
  assign d_read   = d_w1[`NH_HDR_KL_EN] & (d_w1[`NH_HDR_KL_TOKENS] | d_w1[`NH_HDR_KL_HEADS]);
  assign slot_off = {28'd0, slot_reg} << shift_reg;
  assign rd_hs    = rd_valid & rd_ready;
  assign got      = flight_reg[RD_LAT-1] & rsp_valid;

  always @* begin
    state_next = state_reg;
    case (state_reg)
      K_IDLE:  state_next = K_IDLE;
      K_ADDR:  state_next = K_REQ;
      K_REQ:   state_next = rd_ready ? K_WAIT : K_REQ;
      K_WAIT: begin
        if (got) begin
          state_next = (conv && !rsp_poison) ? K_M1 :
              (((hm_n_reg || hm_k_reg) && !rsp_poison) ? K_HM : K_DONE);
        end
      end
      K_HM:    state_next = (hm_h_reg == 4'd15) ? K_DONE : K_HM;
      K_M1:    state_next = m1_done ? K_M2 : K_M1;
      K_M2:    state_next = (m2_done && !m2_start_reg) ? K_DONE : K_M2;
      default: state_next = K_DONE;
    endcase
    if (accept) begin
      state_next = (!cmd_err && d_read) ? K_ADDR : K_DONE;
    end
    if (flush) begin
      state_next = K_IDLE;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= K_IDLE;
      flight_reg <= {RD_LAT{1'b0}};
    end else begin
      state_reg  <= state_next;
      flight_reg <= {flight_reg[RD_LAT-2:0], rd_hs};
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      tokens_reg <= !cmd_err && d_tokens;
      hm_n_reg   <= !cmd_err && d_read && d_w1[`NH_HDR_KL_HEADS] && d_hm_n;
      head_n_reg <= d_head_n;
      hm_k_reg   <= !cmd_err && d_read && d_w1[`NH_HDR_KL_HEADS] && d_hm_k;
      head_k_reg <= d_head_k;
      hm_g_reg   <= !cmd_err && d_read && d_w1[`NH_HDR_KL_HEADS] && d_grouped;
      slot_reg   <= d_w1[`NH_HDR_KL_SLOT];
      shift_reg  <= kl_shift;
      base_reg   <= kl_base;
    end
    if (state_reg == K_ADDR) begin
      addr_reg <= base_reg + slot_off[BA_W-1:0];
    end
    if ((state_reg == K_WAIT) && got) begin
      count_reg  <= rsp_data[15:0];
      hmask_reg  <= rsp_data[31:16];
      poison_reg <= rsp_poison;
    end
  end

  // Kept heads with output columns: h*HEAD_N < N, h = 0..15, one per cycle.
  // A HEAD_MASK bit of a head without columns never reaches a decision of
  // the column walk (its block would lie at or past N). Heads at or above
  // 16 are kept, so any column past 16*HEAD_N is kept.
  always @(posedge clk) begin
    if ((state_reg == K_WAIT) && got) begin
      hm_acc_reg <= 20'd0;
      hm_h_reg   <= 4'd0;
      nmask_reg  <= 16'd0;
    end else if (state_reg == K_HM) begin
      hm_acc_reg <= hm_acc_reg + {4'd0, head_n_reg};
      hm_h_reg   <= hm_h_reg + 4'd1;
      nmask_reg[hm_h_reg] <= (hm_acc_reg < {4'd0, dim_n}) && hmask_reg[hm_h_reg];
    end
  end

  // Kept heads with K terms: h*HEAD_K < K, h = 0..15, in the k loop's units
  // (BF16 walks K as byte steps, so its heads are 2*HEAD_K long).
  always @(posedge clk) begin
    if ((state_reg == K_WAIT) && got) begin
      head_kw_reg <= bf16 ? {head_k_reg, 1'b0} : {1'b0, head_k_reg};
      hk_acc_reg  <= 21'd0;
      kmask_reg   <= 16'd0;
    end else if (state_reg == K_HM) begin
      hk_acc_reg <= hk_acc_reg + {4'd0, head_kw_reg};
      kmask_reg[hm_h_reg] <= (hk_acc_reg < {5'd0, dim_k}) && hmask_reg[hm_h_reg];
    end
  end

  // HM_N with no kept head that has columns (a poisoned header runs no
  // K_HM cycles and has no output row of its own).
  assign hm_none = hm_n_reg && !poison_reg && (nmask_reg == 16'd0) &&
      ({4'd0, dim_n} <= {head_n_reg, 4'd0});

  // Output row count of a CONV/DWCONV: OH*OW, then times BATCH. A product
  // OH*OW above 16 bits already exceeds every COUNT.
  nh_opseq_smul #(
      .AW(32),
      .MW(16)
  ) u_mul_ohow (
      .clk    (clk),
      .rst    (rst),
      .start  ((state_reg == K_WAIT) && got),
      .mcand  ({16'd0, dim_oh}),
      .mplier (dim_ow),
      .done   (m1_done),
      .product(p_ohow)
  );

  nh_opseq_smul #(
      .AW(32),
      .MW(16)
  ) u_mul_rows (
      .clk    (clk),
      .rst    (rst),
      .start  ((state_reg == K_M1) && m1_done),
      .mcand  ({16'd0, p_ohow[15:0]}),
      .mplier (dim_batch),
      .done   (m2_done),
      .product(p_rows)
  );

  // The second product's start cycle still sees the previous done.
  always @(posedge clk) begin
    if (rst) begin
      m2_start_reg <= 1'b0;
    end else begin
      m2_start_reg <= (state_reg == K_M1) && m1_done;
    end
  end

  always @* begin
    err_next = err_reg;
    if (accept) begin
      err_next = 1'b0;
    end else if ((state_reg == K_WAIT) && got && !rsp_poison && !conv) begin
      err_next = tokens_reg && (rsp_data[15:0] > dim_m);
    end else if ((state_reg == K_M2) && m2_done && !m2_start_reg) begin
      err_next = (p_ohow[31:16] == 16'd0) && ({16'd0, count_reg} > p_rows);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_reg <= 1'b0;
    end else begin
      err_reg <= err_next;
    end
  end

  assign rd_valid     = (state_reg == K_REQ);
  assign rd_addr      = addr_reg[BA_W-1:3];
  assign rsp_mine     = got;
  assign inflight     = (flight_reg != {RD_LAT{1'b0}}) || rd_valid;
  assign done         = (state_reg == K_DONE);
  assign tokens       = tokens_reg;
  assign count        = count_reg;
  // No output row: a poisoned header, COUNT 0, or every head with columns
  // pruned. Such a command reads nothing of A, B, the zero points or the
  // parameter records.
  assign zero_rows    = (tokens_reg || hm_n_reg || hm_k_reg || hm_g_reg) &&
      (poison_reg || (tokens_reg && (count_reg == 16'd0)) || hm_none);
  assign hm_n         = hm_n_reg;
  assign hmask        = hmask_reg;
  assign nmask        = nmask_reg;
  assign head_n       = head_n_reg;
  assign hm_k         = hm_k_reg;
  assign head_kw      = head_kw_reg;
  assign kmask        = kmask_reg;
  // Heads at or above 16 are kept: K terms past 16 heads keep the tail.
  assign k_tail       = ({5'd0, dim_k} > {head_kw_reg, 4'd0});
  assign hm_g         = hm_g_reg;
  assign count_err    = err_reg;
  assign poison_valid = (state_reg == K_WAIT) && got && rsp_poison;
  assign poison_addr  = addr_reg;

  // Slot offset bits above the scratchpad size wrap away; the header's mask
  // half is not used by the array (head masks are descriptor errors here),
  // nor is the upper half of the row count product.
  wire unused_ok;
  assign unused_ok = (^slot_off[31:BA_W]) ^ (^p_rows[31:16]) ^ (^d_w1[31:7]);
endmodule

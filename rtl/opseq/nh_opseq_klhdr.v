// nh_opseq_klhdr: keep-list header read of the operand sequencer. For an
// ARRAY command with KL_EN and KL_TOKENS it reads word 0 of keep-list slot
// KL_SLOT (COUNT, HEAD_MASK) during the command's setup, on OPA lane 0 (no
// operand read of the command exists yet), and checks COUNT against the
// descriptor's output row count: MATMUL M, CONV/DWCONV BATCH*OH*OW (two
// shift-and-add products, OH*OW then times BATCH).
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
  wire            rd_hs;
  wire            got;
  wire            m1_done;
  wire            m2_done;
  wire [    31:0] p_ohow;
  wire [    31:0] p_rows;
  reg             m2_start_reg;

  // A reader of the token list: KL_EN and KL_TOKENS (other combinations are
  // descriptor errors of the command checks).
  assign d_tokens = d_w1[`NH_HDR_KL_EN] & d_w1[`NH_HDR_KL_TOKENS];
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
          state_next = (conv && !rsp_poison) ? K_M1 : K_DONE;
        end
      end
      K_M1:    state_next = m1_done ? K_M2 : K_M1;
      K_M2:    state_next = (m2_done && !m2_start_reg) ? K_DONE : K_M2;
      default: state_next = K_DONE;
    endcase
    if (accept) begin
      state_next = (!cmd_err && d_tokens) ? K_ADDR : K_DONE;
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
      slot_reg   <= d_w1[`NH_HDR_KL_SLOT];
      shift_reg  <= kl_shift;
      base_reg   <= kl_base;
    end
    if (state_reg == K_ADDR) begin
      addr_reg <= base_reg + slot_off[BA_W-1:0];
    end
    if ((state_reg == K_WAIT) && got) begin
      count_reg  <= rsp_data[15:0];
      poison_reg <= rsp_poison;
    end
  end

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
      err_next = (rsp_data[15:0] > dim_m);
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
  assign zero_rows    = tokens_reg && (poison_reg || (count_reg == 16'd0));
  assign count_err    = err_reg;
  assign poison_valid = (state_reg == K_WAIT) && got && rsp_poison;
  assign poison_addr  = addr_reg;

  // Slot offset bits above the scratchpad size wrap away; the header's mask
  // half is not used by the array (head masks are descriptor errors here),
  // nor is the upper half of the row count product.
  wire unused_ok;
  assign unused_ok = (^slot_off[31:BA_W]) ^ (^rsp_data[31:16]) ^ (^p_rows[31:16]) ^
      (^d_w1[31:7]) ^ d_w1[`NH_HDR_KL_HEADS];
endmodule

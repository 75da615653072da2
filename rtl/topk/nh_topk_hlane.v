// nh_topk_hlane: one lane of the mass-select histogram. Turns the lane's
// finite non-negative score into its bin (distance of its key below the
// largest key, clamped to NB - 1) and its mass (significand shifted right by
// E' - e'), and adds count 1 and the mass into the lane's copy of the
// histogram, one entry per bin in a FIFO RAM slice, by a read-modify-write:
// R (bin and mass computed, entry read issued), A (entry plus the update,
// written). The RAM returns the old word when the address is written in
// the same cycle, so an update in A takes the registered sum of the
// previous update when it has the same bin (written in the cycle of this
// update's read) instead of the RAM word.
// Also passes the clearing writes and the scan reads of nh_topk_hist to the
// slice. Entry: count in bits CNW-1:0, mass in bits CNW+MW-1:CNW.
// Latency: score in cycle t, entry written in cycle t + 1. Handshakes: none;
// the controller keeps sweeps, updates and scans apart.
`include "nh_defs.vh"

module nh_topk_hlane #(
    parameter integer MAX_TOKENS = 4096,
    parameter integer NB         = 64,
    parameter integer AW         = 9
) (
    // Clock and reset (flush: abort, drops the updates in flight)
    input  wire          clk,
    input  wire          rst,
    input  wire          flush,
    // Update: a finite non-negative score of the lane, and the largest key
    input  wire          in_valid,
    input  wire [  31:0] in_score,
    input  wire [   9:0] kmax,
    // Clearing write (zero entry) and scan read from the controller
    input  wire          clr_en,
    input  wire [AW-1:0] clr_addr,
    input  wire          scan_en,
    input  wire [AW-1:0] scan_addr,
    // Slice port
    output wire          rd_en,
    output wire [AW-1:0] rd_addr,
    input  wire [  63:0] rd_data,
    output wire          wr_en,
    output wire [AW-1:0] wr_addr,
    output wire [  63:0] wr_data,
    // An update is in the pipeline
    output wire          busy
);

  localparam integer LG = $clog2(MAX_TOKENS);
  localparam integer CNW = LG + 1;
  localparam integer MW = `NH_MASS_SIG_W + LG;
  localparam integer EW = CNW + MW;
  localparam integer BW = $clog2(NB);
  localparam integer NB_I = NB;
  localparam [9:0] LAST_BIN = NB_I[9:0] - 10'd1;
  localparam [7:0] SIG_W8 = `NH_MASS_SIG_W;

  generate
    if (EW > 63 || (NB & (NB - 1)) != 0 || NB < 32 || BW > AW) begin : g_bad_params
      $fatal(1, "nh_topk_hlane: entry past 63 bits, or NB not a power of two of 32..2^AW");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // R stage: bin (the entry's address) and mass
  // -------------------------------------------------------------------------
  wire [9:0] key = in_score[`NH_MASS_KEY];
  wire [7:0] exp_x = in_score[30:23];
  wire [7:0] exp_max = kmax[9:2];
  // Subnormals and zero take the exponent 1 (their value is f * 2^(1-150))
  wire [7:0] exp_xe = (exp_x == 8'd0) ? 8'd1 : exp_x;
  wire [7:0] exp_me = (exp_max == 8'd0) ? 8'd1 : exp_max;
  wire [7:0] shift = exp_me - exp_xe;
  wire [23:0] sig = {(exp_x != 8'd0), in_score[22:0]};
  wire [23:0] mass_x = (shift >= SIG_W8) ? 24'd0 : (sig >> shift[4:0]);
  wire [9:0] key_dist = kmax - key;
  wire [BW-1:0] bin_x = (key_dist >= LAST_BIN) ? LAST_BIN[BW-1:0] : key_dist[BW-1:0];

  // -------------------------------------------------------------------------
  // A stage: entry plus the update, written; the last sum kept for the next
  // -------------------------------------------------------------------------
  reg a_valid_reg;
  reg [BW-1:0] a_bin_reg;
  reg [23:0] a_mass_reg;
  reg l_valid_reg;
  reg [BW-1:0] l_bin_reg;
  reg [EW-1:0] l_ent_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      a_valid_reg <= 1'b0;
      l_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= in_valid;
      l_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      a_bin_reg <= bin_x;
      a_mass_reg <= mass_x;
    end
  end

  // The previous update of the lane was written in the cycle of this one's
  // read, which returned the old word: its sum is taken instead.
  wire fwd = l_valid_reg && (l_bin_reg == a_bin_reg);
  wire [EW-1:0] base = fwd ? l_ent_reg : rd_data[EW-1:0];
  wire [CNW-1:0] cnt_new = base[CNW-1:0] + {{CNW - 1{1'b0}}, 1'b1};
  wire [MW-1:0] mass_new = base[EW-1:CNW] + {{MW - 24{1'b0}}, a_mass_reg};
  wire [EW-1:0] ent_new = {mass_new, cnt_new};

  always @(posedge clk) begin
    if (a_valid_reg) begin
      l_bin_reg <= a_bin_reg;
      l_ent_reg <= ent_new;
    end
  end

  // -------------------------------------------------------------------------
  // Slice port
  // -------------------------------------------------------------------------
  wire [AW-1:0] r_addr = {{AW - BW{1'b0}}, bin_x};
  wire [AW-1:0] a_addr = {{AW - BW{1'b0}}, a_bin_reg};
  assign rd_en = in_valid || scan_en;
  assign rd_addr = scan_en ? scan_addr : r_addr;
  assign wr_en = a_valid_reg || clr_en;
  assign wr_addr = clr_en ? clr_addr : a_addr;
  assign wr_data = clr_en ? 64'd0 : {{64 - EW{1'b0}}, ent_new};
  assign busy = a_valid_reg;

  wire unused_bits = (^rd_data[63:EW]) ^ in_score[31];

endmodule

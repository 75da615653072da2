// nh_rf_1r1w: one-write one-read storage array of WORDS words of W bits with
// the ports and timing of nh_ram_1r1w. Arrays of up to FLOP_BITS_MAX bits
// (the RAM wrappers' flop limit) are built here as a flop register file:
// each word is a register on its own gated clock (nh_clock_gate enabled by
// the word's write select), so no word has a hold multiplexer, and the read
// is a one-hot AND-OR select of the addressed word into the read register
// (also on a gated clock, enabled by rd_en). Larger arrays are an
// nh_ram_1r1w, where the platform's macro is mapped. Contents are undefined
// after reset until written; no initial values.
// Latency: a read with rd_en in cycle t presents the word at rd_data in
// cycle t+1 and holds it until the next read. A read of the address written
// in the same cycle returns the old word (read before write).
// Handshakes: none; one write and one read per cycle.
`include "nh_defs.vh"

module nh_rf_1r1w #(
    parameter integer WORDS = 256,
    parameter integer W     = 32
) (
    // Clock and reset (the array has no reset)
    input  wire                     clk,
    input  wire                     rst,
    // Write port
    input  wire                     wr_en,
    input  wire [$clog2(WORDS)-1:0] wr_addr,
    input  wire [            W-1:0] wr_data,
    // Read port
    input  wire                     rd_en,
    input  wire [$clog2(WORDS)-1:0] rd_addr,
    output wire [            W-1:0] rd_data
);

  localparam integer FLOP_BITS_MAX = 4096;

  generate
    if (WORDS < 2 || W < 1) begin : g_check_params
      $fatal(1, "nh_rf_1r1w: WORDS must be at least 2 and W at least 1");
    end
  endgenerate

  generate
    if (WORDS * W > FLOP_BITS_MAX) begin : g_ram
      nh_ram_1r1w #(
          .WORDS(WORDS),
          .W    (W)
      ) u_ram (
          .clk    (clk),
          .rst    (rst),
          .wr_en  (wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end else begin : g_flops
      // The array has no reset.
      wire unused_rst;
      assign unused_rst = rst;

      wire [W-1:0] word[0:WORDS-1];
      // One-hot write and read selects. An address at or above WORDS (a
      // WORDS that is not a power of two) selects nothing.
      wire [WORDS-1:0] wr_oh = {{(WORDS - 1) {1'b0}}, wr_en} << wr_addr;
      wire [WORDS-1:0] rd_oh = {{(WORDS - 1) {1'b0}}, 1'b1} << rd_addr;

      genvar g;
      for (g = 0; g < WORDS; g = g + 1) begin : g_word
        wire gclk;
        reg [W-1:0] word_reg;

        nh_clock_gate u_cg (
            .clk    (clk),
            .en     (wr_oh[g]),
            .test_en(1'b0),
            .gclk   (gclk)
        );

        always @(posedge gclk) begin
          word_reg <= wr_data;
        end

        assign word[g] = word_reg;
      end

      reg [W-1:0] rd_sel;
      integer i;
      always @* begin
        rd_sel = {W{1'b0}};
        for (i = 0; i < WORDS; i = i + 1) begin
          rd_sel = rd_sel | (word[i] & {W{rd_oh[i]}});
        end
      end

      wire rd_gclk;
      reg [W-1:0] rd_data_reg;

      nh_clock_gate u_rd_cg (
          .clk    (clk),
          .en     (rd_en),
          .test_en(1'b0),
          .gclk   (rd_gclk)
      );

      always @(posedge rd_gclk) begin
        rd_data_reg <= rd_sel;
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule

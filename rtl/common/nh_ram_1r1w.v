// nh_ram_1r1w: synchronous RAM wrapper with one write and one read port,
// WORDS words of W bits. Arrays of up to FLOP_BITS_MAX bits are flops;
// larger arrays are where the platform's two-port register-file macro is
// instantiated (marked below), with the behavioral model standing for it in
// simulation. Contents are undefined after reset until written; no initial
// values.
// Latency: a read with rd_en in cycle t presents the word at rd_data in
// cycle t+1 and holds it until the next read. A read of the address written
// in the same cycle returns the old word (read before write).
// Handshakes: none; one write and one read per cycle.
`include "nh_defs.vh"

module nh_ram_1r1w #(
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
      $fatal(1, "nh_ram_1r1w: WORDS must be at least 2 and W at least 1");
    end
  endgenerate

  // The port has the common-cell reset; neither the array nor its output
  // register is reset.
  wire unused_rst;
  assign unused_rst = rst;

  reg [W-1:0] rd_data_reg;

  generate
    if (WORDS * W > FLOP_BITS_MAX) begin : g_macro
      // Register-file macro mapping point. The implementation flow replaces
      // this behavioral model by the platform's one-read one-write macros,
      // tiled to WORDS x W, with wr_en, wr_addr, wr_data, rd_en and rd_addr on
      // the macro pins and rd_data from the macro outputs.
      reg [W-1:0] mem_reg[0:WORDS-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end
    end else begin : g_flops
      // Flop array.
      reg [W-1:0] mem_reg[0:WORDS-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end
    end
  endgenerate

  assign rd_data = rd_data_reg;

endmodule

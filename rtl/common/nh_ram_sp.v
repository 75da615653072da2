// nh_ram_sp: one-port synchronous RAM wrapper, WORDS words of W bits.
// A cycle with ce high and we high writes wdata to addr; ce high and we low
// reads addr. Arrays of up to FLOP_BITS_MAX bits are flops; larger arrays are
// where the platform's SRAM macro is instantiated (marked below), with the
// behavioral model standing for it in simulation. No write mask: the
// scratchpad writes whole code words. Contents are undefined after reset
// until written; no initial values.
// Latency: rdata holds the word read in the previous cycle and keeps it
// until the next read (a write or an idle cycle leaves rdata unchanged).
// Handshakes: none; one access per cycle.
`include "nh_defs.vh"

module nh_ram_sp #(
    parameter integer WORDS = 256,
    parameter integer W     = 32
) (
    // Clock and reset (the array has no reset)
    input  wire                     clk,
    input  wire                     rst,
    // Access port
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(WORDS)-1:0] addr,
    input  wire [            W-1:0] wdata,
    output wire [            W-1:0] rdata
);

  localparam integer FLOP_BITS_MAX = 4096;

  generate
    if (WORDS < 2 || W < 1) begin : g_check_params
      $fatal(1, "nh_ram_sp: WORDS must be at least 2 and W at least 1");
    end
  endgenerate

  // The port has the common-cell reset; neither the array nor its output
  // register is reset.
  wire unused_rst;
  assign unused_rst = rst;

  reg [W-1:0] rdata_reg;

  generate
    if (WORDS * W > FLOP_BITS_MAX) begin : g_macro
      // SRAM macro mapping point. The implementation flow replaces this
      // behavioral model by the platform's one-port SRAM macros, tiled to
      // WORDS x W (for example two deep by two wide 2048x39 macros for a
      // 4096 x 72 scratchpad bank), with ce, we, addr and wdata on the macro
      // pins and rdata from the macro outputs.
      reg [W-1:0] mem_reg[0:WORDS-1];

      always @(posedge clk) begin
        if (ce && we) begin
          mem_reg[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end
    end else begin : g_flops
      // Flop array.
      reg [W-1:0] mem_reg[0:WORDS-1];

      always @(posedge clk) begin
        if (ce && we) begin
          mem_reg[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end
    end
  endgenerate

  assign rdata = rdata_reg;

endmodule

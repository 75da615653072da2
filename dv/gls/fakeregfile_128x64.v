// fakeregfile_128x64: simulation model of the ASAP7 platform's register-file
// macro (128 words of 64 bits, one write and one read port, bit write mask)
// for gate-level simulation of the synthesized netlist. The platform ships
// no model with this macro's pins, so this model stands for it.
// Behavior, as the memory library of the synthesis flow declares it:
//   - a rising wclk with wen_in high writes the bits of wdata_in selected by
//     wmask_in to waddr_in;
//   - a rising rclk with ren_in high presents the word at raddr_in at
//     rdata_out; a read of the word written at the same edge is undefined
//     (X in the bits being written);
//   - a rising rclk with ren_in low leaves rdata_out undefined (X), so a
//     netlist that relies on the macro holding its read data shows X;
//   - an unknown enable or address makes the words or data it may have
//     touched unknown.
// Contents are X until written: there are no initial values.
// Latency: one rclk edge from ren_in to rdata_out.
// Handshakes: none.
`timescale 1ps / 1ps

module fakeregfile_128x64 (
    // Read port
    output reg  [63:0] rdata_out,
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire        rclk,
    // Write port
    input  wire [63:0] wdata_in,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        wclk
);

  localparam integer BITS = 64;
  localparam integer WORDS = 128;

  reg     [BITS-1:0] mem    [0:WORDS-1];
  integer            word;

  // Write port. An unknown mask bit makes its bit unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          mem[word] <= {BITS{1'bx}};
        end
      end else begin
        mem[waddr_in] <= {BITS{1'bx}};
      end
    end
  end

  // Read port. The collision test uses the write port's values at the same
  // edge: both clocks are the same net in the netlist.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      if (wen_in !== 1'b0 && (waddr_in === raddr_in || ^waddr_in === 1'bx)) begin
        rdata_out <= mem[raddr_in] ^ (wmask_in & {BITS{1'bx}});
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule

// fakeram7_256x32: simulation model of the ASAP7 platform's one-port SRAM
// macro (256 words of 32 bits) for gate-level simulation of the synthesized
// netlist. The platform's own model merges a write into the old word (a
// bitwise OR), which no real array does, so this model stands for it.
// Behavior, as the memory library of the synthesis flow declares it:
//   - a cycle with ce_in high writes wd_in to addr_in when we_in is high and
//     presents the old word of addr_in at rd_out after the clock edge (read
//     before write);
//   - a cycle with ce_in low leaves rd_out undefined (X), so a netlist that
//     relies on the macro holding its read data shows X;
//   - an unknown ce_in, we_in or addr_in in an enabled cycle makes the
//     words it may have written unknown.
// Contents are X until written: there are no initial values.
// Latency: one clock edge from an enabled cycle to rd_out.
// Handshakes: none.
`timescale 1ps / 1ps

module fakeram7_256x32 (
    // Read data
    output reg  [31:0] rd_out,
    // Access port
    input  wire [ 7:0] addr_in,
    input  wire        we_in,
    input  wire [31:0] wd_in,
    input  wire        clk,
    input  wire        ce_in
);

  localparam integer BITS = 32;
  localparam integer WORDS = 256;

  reg     [BITS-1:0] mem    [0:WORDS-1];
  integer            word;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {BITS{1'bx}};
    end else if (ce_in === 1'b1 && ^{we_in, addr_in} !== 1'bx) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end else begin
      // Unknown enable, write enable or address: any word may have been
      // written, unless the write enable is known to be low.
      rd_out <= {BITS{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (word = 0; word < WORDS; word = word + 1) begin
            mem[word] <= {BITS{1'bx}};
          end
        end else begin
          mem[addr_in] <= {BITS{1'bx}};
        end
      end
    end
  end

endmodule

// nh_cp_queue: descriptor storage of the 16-entry command queue.
// Each entry holds the whole 512-bit descriptor and one even parity bit per
// 32-bit word. Parity is computed from the incoming descriptor in the write
// cycle; an armed injection (cmdq_inj_arm) then flips one chosen bit of the
// next descriptor written, after its parity was computed, and pulses
// inj_done one cycle later. The read port is combinational from the stored
// flops (16:1 select on rd_slot) and checks parity in the same cycle;
// rd_par_err is valid when the slot holds a written descriptor.
// Latency: write visible to a read in the next cycle. No handshake: the
// scheduler writes only free slots and reads only written ones.
`include "nh_defs.vh"

module nh_cp_queue (
    // Clock and reset
    input  wire                   clk,
    input  wire                   rst,
    // Write port (queue write stage)
    input  wire                   wr_valid,
    input  wire [            3:0] wr_slot,
    input  wire [ `NH_DESC_W-1:0] wr_desc,
    // Parity error injection (register file)
    input  wire                   inj_arm,
    input  wire [            3:0] inj_word,
    input  wire [            4:0] inj_bit,
    output wire                   inj_done,
    // Read port (issue stage)
    input  wire [            3:0] rd_slot,
    output wire [ `NH_DESC_W-1:0] rd_desc,
    output wire                   rd_par_err
);

  localparam integer ENTRIES = 16;  // cmd_tag is 4 bits
  localparam integer WORDS = `NH_DESC_WORDS;

  // Storage (datapath, no reset: a slot is read only after it was written)
  reg [`NH_DESC_W-1:0] data_mem[0:ENTRIES-1];
  reg [WORDS-1:0] par_mem[0:ENTRIES-1];

  // Injection state
  reg inj_armed_reg;
  reg inj_armed_next;
  reg [3:0] inj_word_reg;
  reg [4:0] inj_bit_reg;
  reg inj_done_reg;
  reg inj_done_next;

  wire [WORDS-1:0] rd_par;

  // Parity of the incoming descriptor, one bit per word
  wire [WORDS-1:0] wr_par;
  wire [WORDS-1:0] rd_syn;
  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_par
      assign wr_par[w] = ^wr_desc[w*32+:32];
      assign rd_syn[w] = (^rd_desc[w*32+:32]) ^ rd_par[w];
    end
  endgenerate

  // Injection mask: one bit at word*32 + bit
  wire [8:0] inj_pos = {inj_word_reg, inj_bit_reg};
  wire inj_apply = wr_valid & inj_armed_reg;
  wire [`NH_DESC_W-1:0] inj_mask = {{(`NH_DESC_W - 1) {1'b0}}, inj_apply} << inj_pos;

  always @* begin
    inj_armed_next = inj_armed_reg;
    inj_done_next = 1'b0;
    if (inj_apply) begin
      inj_armed_next = 1'b0;
      inj_done_next = 1'b1;
    end
    if (inj_arm) begin
      inj_armed_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      inj_armed_reg <= 1'b0;
      inj_done_reg <= 1'b0;
    end else begin
      inj_armed_reg <= inj_armed_next;
      inj_done_reg <= inj_done_next;
    end
  end

  // The chosen word and bit are captured with the arm pulse.
  always @(posedge clk) begin
    if (inj_arm) begin
      inj_word_reg <= inj_word;
      inj_bit_reg <= inj_bit;
    end
  end

  always @(posedge clk) begin
    if (wr_valid) begin
      data_mem[wr_slot] <= wr_desc ^ inj_mask;
      par_mem[wr_slot] <= wr_par;
    end
  end

  // Read and parity check
  assign rd_desc = data_mem[rd_slot];
  assign rd_par = par_mem[rd_slot];
  assign rd_par_err = |rd_syn;
  assign inj_done = inj_done_reg;

endmodule

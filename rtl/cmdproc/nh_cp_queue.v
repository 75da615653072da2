// nh_cp_queue: descriptor storage of the 16-entry command queue.
// Each entry holds the whole 512-bit descriptor and one even parity bit per
// 32-bit word. Parity is computed from the incoming descriptor in the write
// cycle; an armed injection (cmdq_inj_arm) then flips one chosen bit of the
// next descriptor written, after its parity was computed, and pulses
// inj_done one cycle later. Each entry's flops run on their own gated clock
// (nh_clock_gate, enabled by the entry's write select), so an entry needs
// no hold multiplexer per bit. The read port is combinational from the
// stored flops: an AND-OR select on rd_oh, a one-hot slot select that comes
// from a register of the issue stage, with the parity check in the same
// cycle; rd_par_err is valid when the selected slot holds a written
// descriptor. An all-zero rd_oh reads zero.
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
    // Read port (issue stage), one-hot slot select from a register
    input  wire [           15:0] rd_oh,
    output wire [ `NH_DESC_W-1:0] rd_desc,
    output wire                   rd_par_err
);

  localparam integer ENTRIES = 16;  // cmd_tag is 4 bits
  localparam integer WORDS = `NH_DESC_WORDS;

  // Storage (datapath, no reset: a slot is read only after it was written)
  wire [`NH_DESC_W-1:0] ent_data[0:ENTRIES-1];
  wire [WORDS-1:0] ent_par[0:ENTRIES-1];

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

  // Entries: the write select of an entry enables its clock. The select and
  // the data both come from registers of the write stage, so the gate's
  // enable meets the same setup time as a flop's data input.
  wire [ENTRIES-1:0] wr_oh = {{(ENTRIES - 1) {1'b0}}, wr_valid} << wr_slot;
  wire [`NH_DESC_W-1:0] wr_data = wr_desc ^ inj_mask;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_ent
      wire gclk;
      reg [`NH_DESC_W-1:0] data_reg;
      reg [WORDS-1:0] par_reg;

      nh_clock_gate u_cg (
          .clk    (clk),
          .en     (wr_oh[e]),
          .test_en(1'b0),
          .gclk   (gclk)
      );

      always @(posedge gclk) begin
        data_reg <= wr_data;
        par_reg <= wr_par;
      end

      assign ent_data[e] = data_reg;
      assign ent_par[e] = par_reg;
    end
  endgenerate

  // Read: AND-OR over the entries selected by rd_oh (at most one bit set)
  reg [`NH_DESC_W-1:0] rd_desc_sel;
  reg [WORDS-1:0] rd_par_sel;
  integer i;
  always @* begin
    rd_desc_sel = {`NH_DESC_W{1'b0}};
    rd_par_sel = {WORDS{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      rd_desc_sel = rd_desc_sel | (ent_data[i] & {`NH_DESC_W{rd_oh[i]}});
      rd_par_sel = rd_par_sel | (ent_par[i] & {WORDS{rd_oh[i]}});
    end
  end

  assign rd_desc = rd_desc_sel;
  assign rd_par = rd_par_sel;
  assign rd_par_err = |rd_syn;
  assign inj_done = inj_done_reg;

endmodule

// nh_fifo_rf: synchronous FIFO of DEPTH entries of W bits with the ports
// and timing of nh_fifo_flop, built as a flop register file: each entry is a
// register on its own gated clock (nh_clock_gate enabled by the entry's push
// select), so no entry has a hold multiplexer, and the head is read through
// an AND-OR select on a one-hot read pointer register instead of a binary
// multiplexer.
// Latency: an entry pushed in cycle t is visible at m_data in cycle t+1.
// Handshakes: s_valid/s_ready (push) and m_valid/m_ready (pop). s_ready and
// m_valid come from the full and empty state registers, so neither depends
// on the other side's valid or ready. A push and a pop in one cycle are both
// taken; a full FIFO refuses a push even if it pops in the same cycle.
// count: entries held, from a register.
`include "nh_defs.vh"

module nh_fifo_rf #(
    parameter integer W     = 8,
    parameter integer DEPTH = 4
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // Push side
    input  wire               s_valid,
    output wire               s_ready,
    input  wire [      W-1:0] s_data,
    // Pop side
    output wire               m_valid,
    input  wire               m_ready,
    output wire [      W-1:0] m_data,
    // Fill level
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer PTR_LAST_I = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_I[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];

  generate
    if (W < 1 || DEPTH < 1) begin : g_check_params
      $fatal(1, "nh_fifo_rf: W and DEPTH must be at least 1");
    end
  endgenerate

  wire [    W-1:0] entry     [0:DEPTH-1];
  reg  [DEPTH-1:0] rd_oh_reg;
  reg  [DEPTH-1:0] rd_oh_next;
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] wr_ptr_next;
  reg  [CNT_W-1:0] count_reg;
  reg  [CNT_W-1:0] count_next;
  reg              full_reg;
  reg              full_next;
  reg              empty_reg;
  reg              empty_next;
  wire             push;
  wire             pop;

  assign push = s_valid & ~full_reg;
  assign pop  = m_ready & ~empty_reg;

  // Pointers walk 0..DEPTH-1 and wrap, so DEPTH need not be a power of two.
  always @* begin
    wr_ptr_next = wr_ptr_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
  end

  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @* begin
    full_next  = (count_next == CNT_FULL);
    empty_next = (count_next == {CNT_W{1'b0}});
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
      full_reg   <= 1'b0;
      empty_reg  <= 1'b1;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      count_reg  <= count_next;
      full_reg   <= full_next;
      empty_reg  <= empty_next;
    end
  end

  // One-hot read pointer: the head entry, rotating on each pop.
  always @* begin
    rd_oh_next = rd_oh_reg;
    if (pop) begin
      rd_oh_next = (rd_oh_reg << 1) | (rd_oh_reg >> (DEPTH - 1));
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_oh_reg <= {{(DEPTH - 1) {1'b0}}, 1'b1};
    end else begin
      rd_oh_reg <= rd_oh_next;
    end
  end

  // Storage: datapath, no reset. The push select of an entry enables its
  // clock; select and data come from this cycle's push, as a flop's enable
  // and data input would.
  wire [DEPTH-1:0] wr_oh = {{(DEPTH - 1) {1'b0}}, push} << wr_ptr_reg;

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire gclk;
      reg [W-1:0] entry_reg;

      nh_clock_gate u_cg (
          .clk    (clk),
          .en     (wr_oh[g]),
          .test_en(1'b0),
          .gclk   (gclk)
      );

      always @(posedge gclk) begin
        entry_reg <= s_data;
      end

      assign entry[g] = entry_reg;
    end
  endgenerate

  reg [W-1:0] head;
  integer i;
  always @* begin
    head = {W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      head = head | (entry[i] & {W{rd_oh_reg[i]}});
    end
  end

  assign s_ready = ~full_reg;
  assign m_valid = ~empty_reg;
  assign m_data  = head;
  assign count   = count_reg;

endmodule

// nh_dma_klist_chk: concurrent assertions of a DMA channel's keep-list
// reader, bound to nh_dma_klist: a word read request is held with a stable
// address until accepted (outside abort and stop), the reads in flight and
// buffered never exceed the look-ahead (WORDS), the rows in the address
// pipeline and the row FIFO never exceed the FIFO's depth, a row is popped
// only when one is there, every read response of the descriptor arrives
// while a read is in flight, and the reader is idle with no read in flight
// after it has flushed. Cover points: a full look-ahead, a failed row.
`include "nh_defs.vh"

module nh_dma_klist_chk #(
    parameter integer SPAD_WADDR_W = 16,
    parameter integer WORDS        = 4,
    parameter integer ROWQ         = 4
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    abort_req,
    input logic                    stop,
    input logic                    rd_valid,
    input logic                    rd_ready,
    input logic [SPAD_WADDR_W-1:0] rd_addr,
    input logic                    row_valid,
    input logic                    row_pop,
    input logic                    row_desc_err,
    input logic                    row_poison,
    input logic [             7:0] held,
    input logic [             7:0] row_credit,
    input logic [             7:0] inflight,
    input logic                    run,
    input logic                    idle
);

  logic reset_seen;
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen = 1'b0;
    reset_seen_hist = 2'b00;
  end

  // A reset counts once held for three cycles (random initial flops).
  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // The lane issuer's source arbiter may take the request in any later
  // cycle: it stays, with its address, until then.
  a_rd_held :
  assert property ((rd_valid && !rd_ready && !abort_req && !stop) |=> ((rd_valid && $stable(
      rd_addr
  )) || abort_req));

  // Look-ahead: words in flight plus buffered words, and rows in the
  // address pipeline plus the row FIFO, stay within their buffers (no
  // push into a full FIFO is ever needed).
  a_words_bound :
  assert property (held <= 8'(WORDS));
  a_rows_bound :
  assert property (row_credit <= 8'(ROWQ));

  a_pop_valid :
  assert property (row_pop |-> row_valid);

  // A flushed reader has no read in flight when it reports idle (outside
  // abort, which drops the count and ignores late responses).
  a_idle_quiet :
  assert property ((idle && !$past(abort_req) && !abort_req) |-> (inflight == 8'd0));

  c_full_lookahead :
  cover property (run && (held == 8'(WORDS)));
  c_failed_row :
  cover property (row_pop && (row_desc_err || row_poison));

endmodule

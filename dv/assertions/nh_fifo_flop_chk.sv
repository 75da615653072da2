// nh_fifo_flop_chk: concurrent assertions for nh_fifo_flop, attached with
// bind. Checks the push and pop handshakes against the fill level, the
// stability of an offered entry, the fill-level bookkeeping and its reset,
// and the fill level and data order against a reference queue kept in this
// checker.
module nh_fifo_flop_chk #(
    parameter int W     = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [              W-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [              W-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(DEPTH);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // No push when full, no pop when empty.
  a_no_push_full :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (count == FULL) |-> !s_ready);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (count == '0) |-> !m_valid);
  a_ready_level :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_ready == (count != FULL));
  a_valid_level :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid == (count != '0));
  // The bound can only be broken when the count field holds values above it.
  if ((1 << CNT_W) - 1 > DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) count <= FULL);
  end
  a_count_step :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 1'b1 |=> count == CNT_W'($past(
      count
  ) + CNT_W'($past(
      push
  )) - CNT_W'($past(
      pop
  ))));

  // An offered entry stays until it is taken, on both sides.
  a_m_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_s_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));

  // a_reset_empty, a_count_queue and a_data_order start at the first reset:
  // before it, the cell's registers hold arbitrary values and rst_last is
  // unknown.
  logic reset_seen;
  logic rst_last;

  initial begin
    reset_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
    rst_last <= rst;
  end

  // A reset empties the FIFO.
  always @(posedge clk) begin
    if (reset_seen && rst_last && !rst) begin
      a_reset_empty : assert (count == '0);
    end
  end

  // Reference queue: the popped entry is the oldest pushed one.
  logic [W-1:0] ref_q[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_q.delete();
    end else begin
      // Every entry pushed and not yet popped is counted.
      if (reset_seen) begin
        a_count_queue : assert (count == CNT_W'(ref_q.size()));
      end
      // Before the first reset the FIFO holds arbitrary entries that the
      // reference queue never saw: the order is checked from then on.
      if (pop && ref_q.size() > 0) begin
        if (reset_seen) begin
          a_data_order : assert (m_data == ref_q[0]);
        end
        void'(ref_q.pop_front());
      end
      if (push) begin
        ref_q.push_back(s_data);
      end
    end
  end

endmodule

// nh_fifo_ram_chk: concurrent assertions for nh_fifo_ram, attached with
// bind. Checks the handshakes against the fill level, the stability of an
// offered entry, the fill-level bookkeeping, that the internal output queue
// never receives RAM data while full, and the data order against a
// reference queue kept in this checker.
module nh_fifo_ram_chk #(
    parameter int W     = 8,
    parameter int DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [              W-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [              W-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count,
    // Internal: RAM data entering the output queue, and the queue's ready
    input logic                       out_push,
    input logic                       out_ready
);

  // The properties hold from the first reset on: before it, the design
  // and this checker's bookkeeping hold random initial values.
  logic reset_seen;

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
  end

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam logic [CNT_W-1:0] FULL = CNT_W'(DEPTH);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  a_no_push_full :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (count == FULL) |-> !s_ready);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (count == '0) |-> !m_valid);
  a_ready_level :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_ready == (count != FULL));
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
  a_out_queue_room :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) out_push |-> out_ready);

  a_m_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_s_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));

  logic [W-1:0] ref_q[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_q.delete();
    end else begin
      if (pop) begin
        a_pop_has_entry : assert (ref_q.size() > 0);
        if (ref_q.size() > 0) begin
          a_data_order : assert (m_data == ref_q[0]);
          void'(ref_q.pop_front());
        end
      end
      if (push) begin
        ref_q.push_back(s_data);
      end
    end
  end

endmodule

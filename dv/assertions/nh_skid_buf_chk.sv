// nh_skid_buf_chk: concurrent assertions for nh_skid_buf, attached with
// bind. Checks the stability of offered data on both sides, that at most
// two entries are held, that m_valid and s_ready follow the entries held,
// that a reset empties the buffer, that s_ready is low in the cycle after
// every reset cycle (so while the reset is held and in the cycle after it),
// and the data order against a reference queue. Every check starts at the first reset: before it the cell's
// registers hold arbitrary values (a reset synchronizer may still be
// filling).
module nh_skid_buf_chk #(
    parameter int W = 8
) (
    input logic         clk,
    input logic         rst,
    input logic         s_valid,
    input logic         s_ready,
    input logic [W-1:0] s_data,
    input logic         m_valid,
    input logic         m_ready,
    input logic [W-1:0] m_data
);

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  a_m_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_s_stable :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));
  // s_ready low only while an entry waits behind a stalled output, or in the
  // cycle after a reset.
  a_ready_low_means_full :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !s_ready |-> m_valid || $past(
      rst
  ));
  // No entry is taken in reset: s_ready is low in the cycle after each reset
  // cycle (from the second reset cycle on and in the first cycle after it).
  a_ready_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !s_ready);

  // The checks marked "from the first reset" start there: before it, the
  // cell's registers hold arbitrary values and rst_last is unknown.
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

  // A reset empties the buffer (from the first reset).
  always @(posedge clk) begin
    if (reset_seen && rst_last && !rst) begin
      a_reset_empty : assert (!m_valid);
    end
  end

  logic [W-1:0] ref_q[$];

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_q.delete();
    end else begin
      // An entry held is offered; s_ready is low only with two entries held
      // or in the cycle after a reset (from the first reset).
      if (reset_seen) begin
        a_valid_level : assert (m_valid == (ref_q.size() != 0));
        a_ready_level : assert (s_ready == ((ref_q.size() < 2) && !rst_last));
      end
      if (pop) begin
        if (reset_seen) begin
          a_pop_has_entry : assert (ref_q.size() > 0);
        end
        if (ref_q.size() > 0) begin
          a_data_order : assert (m_data == ref_q[0]);
          void'(ref_q.pop_front());
        end
      end
      if (push) begin
        ref_q.push_back(s_data);
      end
      if (reset_seen) begin
        a_two_entries : assert (ref_q.size() <= 2);
      end
    end
  end

endmodule

// nh_skid_buf_chk: concurrent assertions for nh_skid_buf, attached with
// bind. Checks the stability of offered data on both sides, that at most
// two entries are held, and the data order against a reference queue.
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
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_s_stable :
  assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid && $stable(
      s_data
  ));
  // s_ready low only while an entry waits behind a stalled output.
  a_ready_low_means_full :
  assert property (@(posedge clk) disable iff (rst) !s_ready |-> m_valid);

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
      a_two_entries : assert (ref_q.size() <= 2);
    end
  end

endmodule

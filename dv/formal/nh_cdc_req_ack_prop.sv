// nh_cdc_req_ack_prop: formal property wrapper of nh_cdc_req_ack with two
// unrelated clocks. s_clk and d_clk are free inputs: each formal step may
// carry a rising edge of either clock, both or neither, so every ratio and
// phase of the two clocks is covered. The synchronizers are the
// two-flop model of nh_sync2 (no metastability model). Both domains are
// reset together from rst at the start, each seeing at least one of its
// clock edges in reset, and no later reset. The destination answers with
// one d_ack per d_valid, at least one d_clk cycle after it.
// Interface properties (the ones of the bound checker): one transfer in
// flight, s_ack answers a transfer and carries the answered d_ack_data,
// d_valid is a pulse, answers precede the next request, and d_data is the
// accepted s_data.
// Lemmas: the request and acknowledge toggles travel as one-step-at-a-time
// chains through the synchronizers, and the source busy, pulse and data
// registers agree with the transfer phase; they name cell registers.
module nh_cdc_req_ack_prop #(
    parameter int W     = 4,
    parameter int ACK_W = 4
) (
    // Clocks and common reset
    input logic             s_clk,
    input logic             d_clk,
    input logic             rst,
    // Source domain inputs
    input logic             s_valid,
    input logic [    W-1:0] s_data,
    // Destination domain inputs
    input logic             d_ack,
    input logic [ACK_W-1:0] d_ack_data
);

  logic             s_ready;
  logic             s_ack;
  logic [ACK_W-1:0] s_ack_data;
  logic             d_valid;
  logic [    W-1:0] d_data;

  nh_cdc_req_ack #(
      .W    (W),
      .ACK_W(ACK_W)
  ) dut (
      .s_clk     (s_clk),
      .s_rst     (rst),
      .s_valid   (s_valid),
      .s_ready   (s_ready),
      .s_data    (s_data),
      .s_ack     (s_ack),
      .s_ack_data(s_ack_data),
      .d_clk     (d_clk),
      .d_rst     (rst),
      .d_valid   (d_valid),
      .d_data    (d_data),
      .d_ack     (d_ack),
      .d_ack_data(d_ack_data)
  );

  // -------------------------------------------------------------------------
  // Reset assumption: rst is high until both clocks have had a rising edge
  // in reset, and low once either domain has left reset. The cell's resets
  // are synchronous, so rst matters at clock edges only.
  // -------------------------------------------------------------------------
  logic s_rst_seen_reg;
  logic d_rst_seen_reg;
  logic s_run_reg;
  logic d_run_reg;
  logic reset_done;

  // Formal initial state of the base case; induction starts from any state.
  initial begin
    s_rst_seen_reg = 1'b0;
    d_rst_seen_reg = 1'b0;
    s_run_reg = 1'b0;
    d_run_reg = 1'b0;
  end

  always @(posedge s_clk) begin
    if (rst) begin
      s_rst_seen_reg <= 1'b1;
    end else if (s_rst_seen_reg && d_rst_seen_reg) begin
      s_run_reg <= 1'b1;
    end
  end

  always @(posedge d_clk) begin
    if (rst) begin
      d_rst_seen_reg <= 1'b1;
    end else if (s_rst_seen_reg && d_rst_seen_reg) begin
      d_run_reg <= 1'b1;
    end
  end

  assign reset_done = s_rst_seen_reg && d_rst_seen_reg;

  always_comb begin
    if (!reset_done) begin
      m_reset_held : assume (rst);
    end
    if (s_run_reg || d_run_reg) begin
      m_no_late_reset : assume (!rst);
    end
  end

  // -------------------------------------------------------------------------
  // Transfer bookkeeping, as in the bound checker
  // -------------------------------------------------------------------------
  logic             s_pending_reg;
  logic [    W-1:0] s_sent_reg;
  logic             d_pending_reg;
  logic [ACK_W-1:0] d_sent_reg;
  logic             d_valid_last_reg;

  always_ff @(posedge s_clk) begin
    if (rst) begin
      s_pending_reg <= 1'b0;
    end else if (s_valid && s_ready) begin
      s_pending_reg <= 1'b1;
      s_sent_reg    <= s_data;
    end else if (s_ack) begin
      s_pending_reg <= 1'b0;
    end
  end

  always_ff @(posedge d_clk) begin
    if (rst) begin
      d_pending_reg    <= 1'b0;
      d_valid_last_reg <= 1'b0;
    end else begin
      d_valid_last_reg <= d_valid;
      if (d_valid) begin
        d_pending_reg <= 1'b1;
      end else if (d_ack) begin
        d_pending_reg <= 1'b0;
        d_sent_reg    <= d_ack_data;
      end
    end
  end

  // The destination answers once per request, at least one cycle after it.
  always_comb begin
    if (!rst && d_ack) begin
      m_d_ack_answers : assume (d_pending_reg && !d_valid);
    end
  end

  // -------------------------------------------------------------------------
  // Interface properties
  // -------------------------------------------------------------------------
  a_s_one_in_flight :
  assert property (@(posedge s_clk) rst || !s_pending_reg || s_ack || !s_ready);
  a_s_ack_answers :
  assert property (@(posedge s_clk) rst || !s_ack || s_pending_reg);
  a_s_ack_data :
  assert property (@(posedge s_clk) rst || !s_ack || s_ack_data == d_sent_reg);
  a_d_pulse :
  assert property (@(posedge d_clk) rst || !d_valid_last_reg || !d_valid);
  a_d_no_overlap :
  assert property (@(posedge d_clk) rst || !d_valid || !d_pending_reg);
  a_d_data :
  assert property (@(posedge d_clk) rst || !d_valid || d_data == s_sent_reg);

  // -------------------------------------------------------------------------
  // Reachability of the checked situations (cover task)
  // -------------------------------------------------------------------------
  logic s_acked_reg;

  always_ff @(posedge s_clk) begin
    if (rst) begin
      s_acked_reg <= 1'b0;
    end else if (s_ack) begin
      s_acked_reg <= 1'b1;
    end
  end

  c_d_valid :
  cover property (@(posedge d_clk) !rst && d_valid);
  // A second transfer completes, accepted in the cycle of the first answer.
  c_back_to_back :
  cover property (@(posedge s_clk) !rst && s_ack && s_valid && s_ready);
  c_second_answer :
  cover property (@(posedge s_clk) !rst && s_ack && s_acked_reg);

  // -------------------------------------------------------------------------
  // Lemmas on the cell's registers, checked at every formal step
  // -------------------------------------------------------------------------
  logic req_s;
  logic req_1;
  logic req_2;
  logic req_seen;
  logic ack_d;
  logic ack_1;
  logic ack_2;
  logic ack_seen;
  logic req_phase;
  logic ack_phase;
  logic req_chain_ok;
  logic ack_chain_ok;

  assign req_s    = dut.s_req_tgl_reg;
  assign req_1    = dut.u_sync_req.meta_reg;
  assign req_2    = dut.u_sync_req.sync_reg;
  assign req_seen = dut.d_req_seen_reg;
  assign ack_d    = dut.d_ack_tgl_reg;
  assign ack_1    = dut.u_sync_ack.meta_reg;
  assign ack_2    = dut.u_sync_ack.sync_reg;
  assign ack_seen = dut.s_ack_seen_reg;

  // A request toggle not yet answered, and an answer not yet seen.
  assign req_phase = req_s != ack_d;
  assign ack_phase = !req_phase && ack_seen != ack_d;
  // Each chain holds at most one change point: a toggle moves one stage per
  // edge of the receiving clock and the next one starts after it arrives.
  assign req_chain_ok = ((req_s != req_1) + (req_1 != req_2) + (req_2 != req_seen)) <= 1;
  assign ack_chain_ok = ((ack_d != ack_1) + (ack_1 != ack_2) + (ack_2 != ack_seen)) <= 1;

  // Until a domain leaves reset, every one of its clock edges was in reset.
  always_comb begin
    l_s_run_after_reset : assert (!s_run_reg || reset_done);
    l_d_run_after_reset : assert (!d_run_reg || reset_done);
    if (s_rst_seen_reg && !s_run_reg) begin
      l_s_in_reset :
      assert (!req_s && !ack_1 && !ack_2 && !ack_seen && !dut.s_busy_reg &&
                             !dut.s_ack_reg && !s_pending_reg);
    end
    if (d_rst_seen_reg && !d_run_reg) begin
      l_d_in_reset :
      assert (!req_1 && !req_2 && !req_seen && !ack_d && !dut.d_valid_reg &&
                             !d_pending_reg && !d_valid_last_reg);
    end
  end

  always_comb begin
    if (reset_done) begin
      l_req_chain : assert (req_chain_ok);
      l_ack_chain : assert (ack_chain_ok);
      // While the request crosses, the answer side is settled, and back.
      l_req_alone : assert (!req_phase || (ack_d == ack_1 && ack_1 == ack_2 && ack_2 == ack_seen));
      l_ack_alone : assert (req_phase || (req_s == req_1 && req_1 == req_2 && req_2 == req_seen));
      l_busy : assert (dut.s_busy_reg == (req_phase || ack_phase));
      l_s_pending : assert (s_pending_reg == (dut.s_busy_reg || dut.s_ack_reg));
      l_ack_pulse : assert (!dut.s_ack_reg || !dut.s_busy_reg);
      l_d_valid_last : assert (!d_valid_last_reg || (d_pending_reg && !dut.d_valid_reg));
      l_d_valid : assert (!dut.d_valid_reg || (req_phase && req_seen == req_s));
      l_d_pending : assert (d_pending_reg == (req_phase && req_seen == req_s && !dut.d_valid_reg));
      l_s_data : assert (!dut.s_busy_reg || dut.s_data_reg == s_sent_reg);
      l_ack_data : assert (!ack_phase || dut.d_ack_data_reg == d_sent_reg);
      l_ack_out : assert (!dut.s_ack_reg || s_ack_data == d_sent_reg);
      l_d_data : assert (!dut.d_valid_reg || d_data == s_sent_reg);
    end
  end

endmodule

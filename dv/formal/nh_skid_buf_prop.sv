// nh_skid_buf_prop: formal property wrapper of nh_skid_buf. Drives the cell
// from free inputs (both sides unconstrained, reset in the first cycle and
// at any later cycle) and states its properties as single-expression
// clocked assertions for SymbiYosys.
// Interface properties: at most two entries are held (occupancy counted
// here from the handshakes), m_valid and s_ready follow the occupancy,
// s_ready is low in the cycle after every reset cycle, an offered entry is
// held until popped, and a tracked entry (any data word,
// pushed at a cycle picked by the free input track_pick) is offered after
// exactly the entries that were ahead of it, with its data: no entry is
// lost, duplicated or reordered.
// Lemmas: internal invariants of the output and skid registers that make
// the interface properties inductive; they name cell registers.
module nh_skid_buf_prop #(
    parameter int W = 8
) (
    // Clock and reset
    input logic         clk,
    input logic         rst,
    // Input channel
    input logic         s_valid,
    input logic [W-1:0] s_data,
    // Output channel
    input logic         m_ready,
    // Picks the push whose entry is tracked (when no entry is tracked)
    input logic         track_pick
);

  localparam int OCC_W = 2;
  localparam logic [OCC_W-1:0] OCC_FULL = OCC_W'(2);

  logic         s_ready;
  logic         m_valid;
  logic [W-1:0] m_data;

  nh_skid_buf #(
      .W(W)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // -------------------------------------------------------------------------
  // Reset assumption: the first cycle is a reset cycle.
  // -------------------------------------------------------------------------
  logic init_reg;
  logic past_run_reg;
  logic past_rst_reg;

  // Formal initial state of the base case; induction starts from any state.
  initial begin
    init_reg = 1'b1;
    past_run_reg = 1'b0;
    past_rst_reg = 1'b0;
  end

  always @(posedge clk) begin
    init_reg     <= 1'b0;
    // The previous cycle was out of reset, so the carried values are valid.
    past_run_reg <= !rst;
    past_rst_reg <= rst;
  end

  always_comb begin
    if (init_reg) begin
      m_reset_first : assume (rst);
    end
  end

  // -------------------------------------------------------------------------
  // Occupancy from the handshakes, and the tracked entry
  // -------------------------------------------------------------------------
  logic [OCC_W-1:0] occ_reg;
  logic             trk_valid_reg;
  logic [    W-1:0] trk_data_reg;
  logic [OCC_W-1:0] trk_ahead_reg;
  logic             trk_start;

  always_ff @(posedge clk) begin
    if (rst) begin
      occ_reg <= '0;
    end else begin
      occ_reg <= occ_reg + OCC_W'(push) - OCC_W'(pop);
    end
  end

  assign trk_start = push && track_pick && !trk_valid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      trk_valid_reg <= 1'b0;
    end else if (trk_start) begin
      trk_valid_reg <= 1'b1;
      trk_data_reg  <= s_data;
      // A pop in the same cycle removes one of the entries ahead.
      trk_ahead_reg <= occ_reg - OCC_W'(pop);
    end else if (trk_valid_reg && pop) begin
      if (trk_ahead_reg == '0) begin
        trk_valid_reg <= 1'b0;
      end else begin
        trk_ahead_reg <= trk_ahead_reg - 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Values carried from the previous cycle
  // -------------------------------------------------------------------------
  logic         m_held_reg;
  logic [W-1:0] m_data_last_reg;
  logic         stream_last_reg;
  logic         trk_in_skid_last_reg;

  always_ff @(posedge clk) begin
    m_held_reg           <= m_valid && !m_ready;
    m_data_last_reg      <= m_data;
    stream_last_reg      <= push && pop;
    trk_in_skid_last_reg <= trk_valid_reg && trk_ahead_reg != '0;
  end

  // -------------------------------------------------------------------------
  // Interface properties
  // -------------------------------------------------------------------------
  // At most two entries are held.
  a_two_entries :
  assert property (@(posedge clk) rst || occ_reg <= OCC_FULL);
  // An entry held is offered, so a pop always takes an entry.
  a_valid_level :
  assert property (@(posedge clk) rst || m_valid == (occ_reg != '0));
  // s_ready is low only with both entries held (full throughput otherwise)
  // or in the cycle after a reset.
  a_ready_level :
  assert property (@(posedge clk) rst || s_ready == ((occ_reg != OCC_FULL) && !past_rst_reg));
  // No entry is taken in reset: s_ready is low in the cycle after each reset
  // cycle, so from the second reset cycle on and in the first cycle after it.
  a_ready_reset :
  assert property (@(posedge clk) !past_rst_reg || !s_ready);
  // A reset empties the buffer.
  a_reset_empty :
  assert property (@(posedge clk) rst || past_run_reg || init_reg || !m_valid);
  // An offered entry stays, with its data, until it is popped.
  a_m_stable :
  assert property (@(posedge clk) rst || !past_run_reg || !m_held_reg ||
                   (m_valid && m_data == m_data_last_reg));
  // The tracked entry is held, behind trk_ahead_reg older entries.
  a_track_held :
  assert property (@(posedge clk) rst || !trk_valid_reg || trk_ahead_reg < occ_reg);
  // With no entry ahead, the tracked entry is the one offered.
  a_track_order :
  assert property (@(posedge clk) rst || !trk_valid_reg || trk_ahead_reg != '0 ||
                   (m_valid && m_data == trk_data_reg));

  // -------------------------------------------------------------------------
  // Reachability of the checked situations (cover task)
  // -------------------------------------------------------------------------
  c_full_stalled :
  cover property (@(posedge clk) !rst && occ_reg == OCC_FULL && !m_ready);
  // The tracked entry waited in the skid register, moved to the output and
  // is popped in the next cycle.
  c_track_via_skid :
  cover property (@(posedge clk) !rst && trk_valid_reg && trk_ahead_reg == '0 && pop &&
                  past_run_reg && trk_in_skid_last_reg);
  c_stream :
  cover property (@(posedge clk) !rst && push && pop && past_run_reg && stream_last_reg);
  // An entry offered in the cycle after a reset waits for s_ready.
  c_refused_after_reset :
  cover property (@(posedge clk) !rst && past_rst_reg && s_valid);

  // -------------------------------------------------------------------------
  // Lemmas on the cell's registers
  // -------------------------------------------------------------------------
  l_skid_behind_out :
  assert property (@(posedge clk) rst || !dut.skid_valid_reg || dut.out_valid_reg);
  l_occupancy :
  assert property (@(posedge clk) rst ||
                   occ_reg == OCC_W'(dut.out_valid_reg) + OCC_W'(dut.skid_valid_reg));
  l_ready_flop :
  assert property (@(posedge clk) rst || past_rst_reg || dut.s_ready_reg == !dut.skid_valid_reg);
  l_track_in_skid :
  assert property (@(posedge clk) rst || !trk_valid_reg || trk_ahead_reg == '0 ||
                   dut.skid_data_reg == trk_data_reg);

endmodule

// nh_fifo_rf_prop: formal property wrapper of nh_fifo_rf, the FIFO whose
// entries are registers on gated clocks. Drives the cell from free inputs
// (push and pop sides unconstrained, reset in the first cycle and at any
// later cycle). The proof runs with multiclock on: clk is a free input too,
// so the clock gate latches and the gated entry registers are modeled as
// they are written, with every input free to change in either clock phase.
// Until the first rising edge of clk, clk is low, so that no edge is seen
// from an unknown earlier clock level.
// Interface properties (those of nh_fifo_flop, stated the same way): the
// fill level stays within DEPTH, s_ready and m_valid follow the fill level,
// the fill level steps by pushes minus pops, an offered entry is held until
// popped, and a tracked entry (any data word, pushed at a cycle picked by
// the free input track_pick) is offered after exactly the entries that were
// ahead of it, with its data.
// Lemmas: internal invariants of the one-hot read pointer and the entry
// registers that make the interface properties inductive; they name cell
// registers.
module nh_fifo_rf_prop #(
    parameter int W     = 8,
    parameter int DEPTH = 4
) (
    // Clock and reset
    input logic         clk,
    input logic         rst,
    // Push side
    input logic         s_valid,
    input logic [W-1:0] s_data,
    // Pop side
    input logic         m_ready,
    // Picks the push whose entry is tracked (when no entry is tracked)
    input logic         track_pick
);

  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int SUM_W = (CNT_W > PTR_W ? CNT_W : PTR_W) + 1;
  localparam logic [CNT_W-1:0] FULL = CNT_W'(DEPTH);
  localparam logic [SUM_W-1:0] DEPTH_S = SUM_W'(DEPTH);

  logic             s_ready;
  logic             m_valid;
  logic [    W-1:0] m_data;
  logic [CNT_W-1:0] count;

  nh_fifo_rf #(
      .W    (W),
      .DEPTH(DEPTH)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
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

  // Formal initial state of the base case; induction starts from any state.
  initial begin
    init_reg = 1'b1;
    past_run_reg = 1'b0;
  end

  always @(posedge clk) begin
    init_reg     <= 1'b0;
    // The previous cycle was out of reset, so the carried values are valid.
    past_run_reg <= !rst;
  end

  always_comb begin
    if (init_reg) begin
      m_reset_first : assume (rst);
      m_start_low : assume (!clk);
    end
  end

  // -------------------------------------------------------------------------
  // Values carried from the previous cycle
  // -------------------------------------------------------------------------
  logic [CNT_W-1:0] count_expect_reg;
  logic             m_held_reg;
  logic [    W-1:0] m_data_last_reg;

  always_ff @(posedge clk) begin
    count_expect_reg <= count + CNT_W'(push) - CNT_W'(pop);
    m_held_reg       <= m_valid && !m_ready;
    m_data_last_reg  <= m_data;
  end

  // -------------------------------------------------------------------------
  // Tracked entry: position counts the entries ahead of it.
  // -------------------------------------------------------------------------
  logic             trk_valid_reg;
  logic [    W-1:0] trk_data_reg;
  logic [CNT_W-1:0] trk_ahead_reg;
  logic             trk_start;

  assign trk_start = push && track_pick && !trk_valid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      trk_valid_reg <= 1'b0;
    end else if (trk_start) begin
      trk_valid_reg <= 1'b1;
      trk_data_reg  <= s_data;
      // A pop in the same cycle removes one of the entries ahead.
      trk_ahead_reg <= count - CNT_W'(pop);
    end else if (trk_valid_reg && pop) begin
      if (trk_ahead_reg == '0) begin
        trk_valid_reg <= 1'b0;
      end else begin
        trk_ahead_reg <= trk_ahead_reg - 1'b1;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Interface properties
  // -------------------------------------------------------------------------
  // No overflow: the fill level never passes DEPTH.
  a_count_bound :
  assert property (@(posedge clk) rst || count <= FULL);
  // No push when full, no pop when empty: the flags follow the fill level.
  a_ready_level :
  assert property (@(posedge clk) rst || s_ready == (count != FULL));
  a_valid_level :
  assert property (@(posedge clk) rst || m_valid == (count != '0));
  // The fill level is the pushes minus the pops.
  a_count_step :
  assert property (@(posedge clk) rst || !past_run_reg || count == count_expect_reg);
  // A reset empties the FIFO.
  a_reset_empty :
  assert property (@(posedge clk) rst || past_run_reg || init_reg || count == '0);
  // An offered entry stays, with its data, until it is popped.
  a_m_stable :
  assert property (@(posedge clk) rst || !past_run_reg || !m_held_reg ||
                   (m_valid && m_data == m_data_last_reg));
  // The tracked entry is held, behind trk_ahead_reg older entries.
  a_track_held :
  assert property (@(posedge clk) rst || !trk_valid_reg || trk_ahead_reg < count);
  // With no entry ahead, the tracked entry is the one offered.
  a_track_order :
  assert property (@(posedge clk) rst || !trk_valid_reg || trk_ahead_reg != '0 ||
                   (m_valid && m_data == trk_data_reg));

  // -------------------------------------------------------------------------
  // Reachability of the checked situations (cover task)
  // -------------------------------------------------------------------------
  c_full_pop_refused_push :
  cover property (@(posedge clk) !rst && count == FULL && m_ready && s_valid);
  c_track_behind_all :
  cover property (@(posedge clk) !rst && trk_valid_reg && trk_ahead_reg == FULL - 1'b1);
  c_track_popped_full :
  cover property (@(posedge clk) !rst && trk_valid_reg && trk_ahead_reg == '0 && pop &&
                  count == FULL);

  // -------------------------------------------------------------------------
  // Lemmas on the cell's registers
  // -------------------------------------------------------------------------
  logic [PTR_W-1:0] rd_idx;
  logic             rd_onehot;
  logic [SUM_W-1:0] wr_sum;
  logic [SUM_W-1:0] wr_expect;
  logic [SUM_W-1:0] trk_sum;
  logic [PTR_W-1:0] trk_ptr;
  logic [    W-1:0] trk_stored;

  // Index of the one-hot read pointer, and whether it is one-hot.
  always_comb begin
    rd_idx    = '0;
    rd_onehot = (dut.rd_oh_reg != '0) && ((dut.rd_oh_reg & (dut.rd_oh_reg - 1'b1)) == '0);
    for (int i = 0; i < DEPTH; i++) begin
      if (dut.rd_oh_reg[i]) begin
        rd_idx = PTR_W'(i);
      end
    end
  end

  // Pointer plus offset, wrapped once into 0..DEPTH-1.
  always_comb begin
    wr_sum    = SUM_W'(rd_idx) + SUM_W'(dut.count_reg);
    wr_expect = (wr_sum >= DEPTH_S) ? wr_sum - DEPTH_S : wr_sum;
    trk_sum   = SUM_W'(rd_idx) + SUM_W'(trk_ahead_reg);
    trk_ptr   = PTR_W'((trk_sum >= DEPTH_S) ? trk_sum - DEPTH_S : trk_sum);
  end

  always_comb begin
    trk_stored = dut.entry[trk_ptr];
  end

  // Checked at every formal step (a clock-edge check would leave the steps
  // between edges without the induction hypothesis), once the formal start
  // is over: the first rising edge of clk is a reset edge.
  always_comb begin
    if (!init_reg) begin
      l_rd_onehot : assert (rd_onehot);
      l_wr_ptr_range : assert (SUM_W'(dut.wr_ptr_reg) < DEPTH_S);
      l_wr_ptr : assert (SUM_W'(dut.wr_ptr_reg) == wr_expect);
      l_full_flag : assert (dut.full_reg == (dut.count_reg == FULL));
      l_empty_flag : assert (dut.empty_reg == (dut.count_reg == '0));
      l_count_range : assert (dut.count_reg <= FULL);
      // After a reset edge the registers hold their reset values; after
      // any other edge the fill level is the carried expectation and a held
      // entry is still offered (the entries change only at clock edges).
      if (!past_run_reg) begin
        l_reset_state :
        assert (dut.count_reg == '0 && dut.wr_ptr_reg == '0 && !trk_valid_reg &&
                                dut.rd_oh_reg == DEPTH'(1));
      end else begin
        l_count_carried : assert (dut.count_reg == count_expect_reg);
        if (m_held_reg) begin
          l_held_carried : assert (m_valid && m_data == m_data_last_reg);
        end
      end
      if (trk_valid_reg) begin
        l_track_ahead : assert (trk_ahead_reg < dut.count_reg);
        l_track_stored : assert (trk_stored == trk_data_reg);
      end
    end
  end

endmodule

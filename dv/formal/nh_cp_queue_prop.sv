// nh_cp_queue_prop: formal property wrapper of nh_cp_queue, the descriptor
// storage of the command queue (16 entries on gated clocks, one even parity
// bit per 32-bit word, armed error injection). Drives the cell from free
// inputs: write valid, slot and descriptor, the arm pulse with its word and
// bit, and the one-hot read select (any value) change freely in any cycle;
// reset in the first cycle and at any later cycle. The proof runs with
// multiclock on (clk a free input, the clock gate latches modeled as
// written); until the first rising edge of clk, clk is low.
// A reference model of the injection (armed flag, chosen word and bit,
// captured with the arm pulse; an armed write consumes it unless a new arm
// comes in the same cycle) decides whether a write is injected. A tracked
// write (picked by the free input track_pick, any slot, any descriptor, at
// any time) is followed until its slot is written again (cover task).
// Proved interface properties: inj_done pulses exactly one cycle after each
// injected write; an all-zero select reads zero with no parity error.
// The read-back and parity properties of the entries (a clean entry reads
// with its descriptor and no parity error, an injected one with the chosen
// bit flipped and a parity error) are checked in simulation by
// nh_cp_queue_chk; their k-induction on the 16 x 512-bit gated entries did
// not finish within the run-time budget, so they are not stated here. The
// cover task uses the tracked write to reach an injected read.
// Lemmas: the injection registers agree with the reference; they name cell
// registers.
`include "nh_defs.vh"

module nh_cp_queue_prop (
    // Clock and reset
    input logic                  clk,
    input logic                  rst,
    // Write port
    input logic                  wr_valid,
    input logic [           3:0] wr_slot,
    input logic [`NH_DESC_W-1:0] wr_desc,
    // Injection arm
    input logic                  inj_arm,
    input logic [           3:0] inj_word,
    input logic [           4:0] inj_bit,
    // Read select (free: not only one-hot)
    input logic [          15:0] rd_oh,
    // Picks the write whose entry is tracked
    input logic                  track_pick
);

  localparam int ENTRIES = 16;
  localparam int DW = `NH_DESC_W;

  logic          inj_done;
  logic [DW-1:0] rd_desc;
  logic          rd_par_err;

  nh_cp_queue dut (
      .clk       (clk),
      .rst       (rst),
      .wr_valid  (wr_valid),
      .wr_slot   (wr_slot),
      .wr_desc   (wr_desc),
      .inj_arm   (inj_arm),
      .inj_word  (inj_word),
      .inj_bit   (inj_bit),
      .inj_done  (inj_done),
      .rd_oh     (rd_oh),
      .rd_desc   (rd_desc),
      .rd_par_err(rd_par_err)
  );

  // -------------------------------------------------------------------------
  // Reset assumption: the first cycle is a reset cycle, clk starts low.
  // -------------------------------------------------------------------------
  logic init_reg;

  // Formal initial state of the base case; induction starts from any state.
  initial begin
    init_reg = 1'b1;
  end

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always_comb begin
    if (init_reg) begin
      m_reset_first : assume (rst);
      m_start_low : assume (!clk);
    end
  end

  // -------------------------------------------------------------------------
  // Reference model of the injection and of the entries' state
  // -------------------------------------------------------------------------
  logic               ref_armed_reg;
  logic [        3:0] ref_word_reg;
  logic [        4:0] ref_bit_reg;
  logic               ref_done_reg;
  logic               ref_apply;

  assign ref_apply = wr_valid && ref_armed_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      ref_armed_reg <= 1'b0;
      ref_done_reg  <= 1'b0;
    end else begin
      // A new arm in the cycle of an injected write stays armed.
      ref_armed_reg <= inj_arm || (ref_armed_reg && !wr_valid);
      ref_done_reg  <= ref_apply;
    end
  end

  always_ff @(posedge clk) begin
    if (inj_arm) begin
      ref_word_reg <= inj_word;
      ref_bit_reg  <= inj_bit;
    end
  end

  // Tracked entry: its descriptor as written and its injection, until the
  // slot is written again (then the new write is tracked). A write in a
  // reset cycle is not tracked.
  logic          trk_valid_reg;
  logic [   3:0] trk_slot_reg;
  logic [DW-1:0] trk_data_reg;
  logic          trk_inj_reg;
  logic [   8:0] trk_pos_reg;
  logic [DW-1:0] trk_expect;

  always_ff @(posedge clk) begin
    if (rst) begin
      trk_valid_reg <= 1'b0;
    end else if (wr_valid && (track_pick || (trk_valid_reg && wr_slot == trk_slot_reg))) begin
      trk_valid_reg <= 1'b1;
      trk_slot_reg  <= wr_slot;
      trk_data_reg  <= wr_desc;
      trk_inj_reg   <= ref_armed_reg;
      trk_pos_reg   <= {ref_word_reg, ref_bit_reg};
    end
  end

  // The stored descriptor: the chosen bit flipped when injected.
  always_comb begin
    trk_expect = trk_data_reg ^ (DW'(trk_inj_reg) << trk_pos_reg);
  end

  logic rd_tracked;

  assign rd_tracked = trk_valid_reg && rd_oh == (16'd1 << trk_slot_reg);

  // inj_done pulses one cycle after each injected write, and only then.
  a_inj_done :
  assert property (@(posedge clk) rst || init_reg || inj_done == ref_done_reg);
  // An all-zero read select reads zero and no parity error.
  a_read_none :
  assert property (@(posedge clk) rd_oh != '0 || (rd_desc == '0 && !rd_par_err));

  // -------------------------------------------------------------------------
  // Reachability of the checked situations (cover task)
  // -------------------------------------------------------------------------
  c_read_injected :
  cover property (@(posedge clk) !rst && rd_tracked && trk_inj_reg && rd_par_err);
  c_read_clean_after_injected :
  cover property (@(posedge clk) !rst && rd_tracked && !trk_inj_reg && inj_done);
  c_arm_with_injected_write :
  cover property (@(posedge clk) !rst && inj_arm && ref_apply);


  // -------------------------------------------------------------------------
  // Lemmas on the cell's registers, checked at every formal step once the
  // formal start is over (the entries and the wrapper registers change only
  // at rising edges of clk).
  // -------------------------------------------------------------------------
  always_comb begin
    if (!init_reg) begin
      l_armed : assert (dut.inj_armed_reg == ref_armed_reg);
      l_done : assert (dut.inj_done_reg == ref_done_reg);
      if (ref_armed_reg) begin
        l_word : assert (dut.inj_word_reg == ref_word_reg);
        l_bit : assert (dut.inj_bit_reg == ref_bit_reg);
      end
    end
  end


endmodule

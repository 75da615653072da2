// nh_cp_queue_chk: concurrent assertions of the command queue storage,
// bound to nh_cp_queue. A reference of the injection (armed flag, chosen
// word and bit captured with the arm pulse, consumed by the next write
// unless re-armed in the same cycle) and of the descriptors written since
// the last reset checks the read port: a written entry that was not
// injected reads with its descriptor and no parity error; an injected one
// reads with exactly the chosen bit flipped and a parity error; inj_done
// pulses exactly one cycle after each injected write; an all-zero select
// reads zero. The same properties are proved on the cell (formal wrapper
// nh_cp_queue_prop).
`include "nh_defs.vh"

module nh_cp_queue_chk (
    input logic                  clk,
    input logic                  rst,
    // Write port
    input logic                  wr_valid,
    input logic [           3:0] wr_slot,
    input logic [`NH_DESC_W-1:0] wr_desc,
    // Injection
    input logic                  inj_arm,
    input logic [           3:0] inj_word,
    input logic [           4:0] inj_bit,
    input logic                  inj_done,
    // Read port
    input logic [          15:0] rd_oh,
    input logic [`NH_DESC_W-1:0] rd_desc,
    input logic                  rd_par_err
);

  localparam int ENTRIES = 16;
  localparam int DW = `NH_DESC_W;

  // The properties hold from the first reset on (random initial values
  // before it); a reset counts once held for three cycles, as in the unit's
  // checker.
  logic       reset_seen;
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen = 1'b0;
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  // Reference of the injection
  logic ref_armed_reg;
  logic [3:0] ref_word_reg;
  logic [4:0] ref_bit_reg;
  logic ref_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      ref_armed_reg <= 1'b0;
      ref_done_reg  <= 1'b0;
    end else begin
      ref_armed_reg <= inj_arm || (ref_armed_reg && !wr_valid);
      ref_done_reg  <= wr_valid && ref_armed_reg;
    end
    if (inj_arm) begin
      ref_word_reg <= inj_word;
      ref_bit_reg  <= inj_bit;
    end
  end

  // Reference entries: the descriptor as stored (the chosen bit flipped on
  // an injected write) and whether it was injected.
  logic [     DW-1:0] ref_data_reg    [ENTRIES];
  logic [ENTRIES-1:0] ref_written_reg;
  logic [ENTRIES-1:0] ref_inj_reg;
  logic [     DW-1:0] wr_expect;

  initial begin
    ref_written_reg = '0;
  end

  always_comb begin
    wr_expect = wr_desc;
    if (ref_armed_reg) begin
      wr_expect[{ref_word_reg, ref_bit_reg}] = ~wr_desc[{ref_word_reg, ref_bit_reg}];
    end
  end

  always @(posedge clk) begin
    if (rst || !reset_seen) begin
      ref_written_reg <= '0;
    end else if (wr_valid) begin
      ref_written_reg[wr_slot] <= 1'b1;
      ref_inj_reg[wr_slot]     <= ref_armed_reg;
      ref_data_reg[wr_slot]    <= wr_expect;
    end
  end

  // Read select decoded here
  logic          rd_one;
  logic [   3:0] rd_idx;
  logic          rd_checked;

  always_comb begin
    rd_one = $onehot(rd_oh);
    rd_idx = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (rd_oh[i]) begin
        rd_idx = 4'(i);
      end
    end
    rd_checked = rd_one && ref_written_reg[rd_idx];
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !reset_seen);

  // A written entry reads with its descriptor as stored.
  a_read_data :
  assert property (rd_checked |-> rd_desc == ref_data_reg[rd_idx]);
  // Parity: intact unless the entry was injected.
  a_par_clean :
  assert property ((rd_checked && !ref_inj_reg[rd_idx]) |-> !rd_par_err);
  a_par_injected :
  assert property ((rd_checked && ref_inj_reg[rd_idx]) |-> rd_par_err);
  // inj_done pulses one cycle after each injected write, and only then
  // (checked from the second cycle after a reset).
  a_inj_done :
  assert property (!$past(rst) |-> inj_done == ref_done_reg);
  // An all-zero select reads zero.
  a_read_none :
  assert property ((rd_oh == '0) |-> (rd_desc == '0 && !rd_par_err));

  c_read_injected :
  cover property (rd_checked && ref_inj_reg[rd_idx] && rd_par_err);

endmodule

// nh_array_chk: concurrent assertions for nh_mac_array (bound in
// nh_compute_binds.sv). The row-edge k-step flags are skewed by one cycle per
// row, operand valids come with a k-step, the drain shift copies agree and a
// bank being shifted out never receives a new k-step. BF16 beats come in
// order (a high beat after its low beat, nothing else between them but
// bubbles), checksum injection reaches one row at most, and INT8 and BF16
// tile completions never fall in one cycle.
module nh_array_chk #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16
) (
    input logic                  clk,
    input logic                  rst,
    input logic [ARRAY_ROWS-1:0] a_valid_edge,
    input logic [ARRAY_ROWS-1:0] k_valid_edge,
    input logic [ARRAY_ROWS-1:0] k_first_edge,
    input logic [ARRAY_ROWS-1:0] k_last_edge,
    input logic [ARRAY_ROWS-1:0] k_bank_edge,
    input logic [ARRAY_ROWS-1:0] k_fp_edge,
    input logic [ARRAY_ROWS-1:0] k_hi_edge,
    input logic [ARRAY_ROWS-1:0] k_inj_edge,
    input logic [ARRAY_ROWS-1:0] k_i4_edge,
    input logic                  int_done,
    input logic                  fp_done,
    input logic [ARRAY_COLS-1:0] dr_shift,
    input logic [ARRAY_COLS-1:0] dr_bank
);

  // Checking starts a few cycles after the first reset: before it the
  // design and its environment start from random state, and $past looks
  // back up to NH_SPAD_RD_LAT cycles.
  logic [3:0] settle_reg = 4'd0;
  always_ff @(posedge clk) begin
    if (rst) begin
      settle_reg <= 4'd1;
    end else if (settle_reg != 4'd0 && settle_reg != 4'd15) begin
      settle_reg <= settle_reg + 4'd1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || (settle_reg != 4'd15));

  genvar r;
  generate
    for (r = 0; r < ARRAY_ROWS; r = r + 1) begin : g_row
      a_a_valid_in_kstep :
      assert property (a_valid_edge[r] |-> k_valid_edge[r]);
      if (r > 0) begin : g_skew
        a_skew_valid :
        assert property (k_valid_edge[r] == $past(k_valid_edge[r-1]));
        a_skew_flags :
        assert property (k_valid_edge[r] |->
            {k_first_edge[r], k_last_edge[r], k_bank_edge[r], k_fp_edge[r], k_hi_edge[r],
             k_i4_edge[r]} == $past(
            {k_first_edge[r-1], k_last_edge[r-1], k_bank_edge[r-1], k_fp_edge[r-1],
             k_hi_edge[r-1], k_i4_edge[r-1]}
        ));
      end
    end
  endgenerate

  // BF16 beat order at row 0 (the other rows follow by the skew). An abort
  // can leave a low beat without its high beat; the next tile then starts
  // with a low beat that carries k_first.
  logic lo_pending_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      lo_pending_reg <= 1'b0;
    end else if (k_valid_edge[0]) begin
      lo_pending_reg <= k_fp_edge[0] & ~k_hi_edge[0];
    end
  end

  a_bf16_hi_after_lo :
  assert property (k_valid_edge[0] && k_fp_edge[0] && k_hi_edge[0] |-> lo_pending_reg);
  a_bf16_lo_not_twice :
  assert property (k_valid_edge[0] && !(k_fp_edge[0] && k_hi_edge[0]) && lo_pending_reg
                   |-> k_first_edge[0]);
  // k_hi is the BF16 high beat, or in an INT4 k-step the upper-half flag.
  a_bf16_hi_is_fp :
  assert property (k_valid_edge[0] && k_hi_edge[0] |-> k_fp_edge[0] || k_i4_edge[0]);
  a_i4_not_fp :
  assert property (k_valid_edge[0] && k_i4_edge[0] |-> !k_fp_edge[0]);

  a_inj_one_row :
  assert property ($onehot0(k_inj_edge & k_valid_edge));
  a_inj_int8_only :
  assert property (k_valid_edge[0] && k_inj_edge[0] |-> !k_fp_edge[0]);
  a_done_formats_apart :
  assert property (!(int_done && fp_done));

  // Every column shifts, or (INT4) the lower or the upper half of them.
  localparam logic [ARRAY_COLS-1:0] COLS_LO = {
    {(ARRAY_COLS / 2) {1'b0}}, {(ARRAY_COLS / 2) {1'b1}}
  };
  a_shift_copies :
  assert property ((dr_shift == '0) || (dr_shift == '1) || (dr_shift == COLS_LO) ||
                   (dr_shift == ~COLS_LO));

  // The bank select copies load together with the shift (no reset: they
  // agree from the first drain on).
  a_bank_copies :
  assert property ((|dr_shift) |-> (dr_bank == '0) || (dr_bank == '1));

  a_no_kstep_into_drained_bank :
  assert property ((|dr_shift) |-> !(k_valid_edge[0] && (k_bank_edge[0] == dr_bank[0])));

endmodule

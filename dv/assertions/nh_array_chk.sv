// nh_array_chk: concurrent assertions for nh_mac_array (bound in
// nh_compute_binds.sv). The row-edge k-step flags are skewed by one cycle per
// row, operand valids come with a k-step, the drain shift copies agree and a
// bank being shifted out never receives a new k-step.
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
    input logic [ARRAY_COLS-1:0] dr_shift,
    input logic                  dr_bank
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
            {k_first_edge[r], k_last_edge[r], k_bank_edge[r]} ==
            $past(
            {k_first_edge[r-1], k_last_edge[r-1], k_bank_edge[r-1]}
        ));
      end
    end
  endgenerate

  a_shift_copies :
  assert property ((dr_shift == '0) || (dr_shift == '1));

  a_no_kstep_into_drained_bank :
  assert property (dr_shift[0] |-> !(k_valid_edge[0] && (k_bank_edge[0] == dr_bank)));

endmodule

// nh_arb_rr_prop: formal property wrapper of nh_arb_rr. Drives the cell
// from free inputs (requests and advance unconstrained, reset in the first
// cycle and at any later cycle) and states its properties as
// single-expression clocked assertions for SymbiYosys.
// Interface properties: the grant is one-hot or zero, goes only to a
// requester, is non-zero whenever a request is pending, and a requester
// held high sees at most N-1 advancing grants to others before its own
// grant (bounded wait), also when a grant to it is not taken (advance low).
// Lemmas: the pointer mask holds the requesters strictly above the last
// advancing grant, and a waiting requester's count of grants to others plus
// the requesters the pointer still has to pass before it is at most N-1.
module nh_arb_rr_prop #(
    parameter int N = 4
) (
    // Clock and reset
    input logic         clk,
    input logic         rst,
    // Requests and pointer update
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int WAIT_W = $clog2(N + 1);
  localparam int DIST_W = $clog2(2 * N + 1);

  logic [N-1:0] grant;

  nh_arb_rr #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .req    (req),
      .grant  (grant),
      .advance(advance)
  );

  // -------------------------------------------------------------------------
  // Reset assumption: the first cycle is a reset cycle.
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
    end
  end

  // -------------------------------------------------------------------------
  // Interface properties
  // -------------------------------------------------------------------------
  a_onehot :
  assert property (@(posedge clk) rst || (grant & (grant - 1'b1)) == '0);
  a_grant_to_requester :
  assert property (@(posedge clk) rst || (grant & ~req) == '0);
  a_work_conserving :
  assert property (@(posedge clk) rst || req == '0 || grant != '0);

  // Lemma: the mask is all ones above the last granted position (zero when
  // that position is N-1), so bit 0 is clear and its complement is a run of
  // ones from bit 0.
  logic [N-1:0] mask_inv;

  assign mask_inv = ~dut.mask_reg;

  l_mask_shape :
  assert property (@(posedge clk) rst || (!dut.mask_reg[0] &&
                   (mask_inv & (mask_inv + 1'b1)) == '0));

  // Pointer distance: requesters strictly between the last granted position
  // and requester i, going upward with wrap. Bits of the mask are the
  // positions above the last grant.
  logic [DIST_W-1:0] mask_ones;

  always_comb begin
    mask_ones = '0;
    for (int j = 0; j < N; j++) begin
      mask_ones = mask_ones + DIST_W'(dut.mask_reg[j]);
    end
  end

  // Bounded wait: advancing grants to others while requester i is held.
  for (genvar i = 0; i < N; i++) begin : g_req
    logic [WAIT_W-1:0] wait_cnt_reg;
    logic [WAIT_W-1:0] serve_cnt_reg;
    logic [DIST_W-1:0] mask_below;
    logic [DIST_W-1:0] ptr_dist;

    always_ff @(posedge clk) begin
      if (rst || !req[i] || grant[i]) begin
        wait_cnt_reg <= '0;
      end else if (advance && grant != '0) begin
        wait_cnt_reg <= wait_cnt_reg + 1'b1;
      end
    end

    // As above, but a grant to i counts only when it advances: a grant that
    // is not taken does not end the wait.
    always_ff @(posedge clk) begin
      if (rst || !req[i] || (grant[i] && advance)) begin
        serve_cnt_reg <= '0;
      end else if (advance && grant != '0) begin
        serve_cnt_reg <= serve_cnt_reg + 1'b1;
      end
    end

    always_comb begin
      mask_below = '0;
      for (int j = 0; j < i; j++) begin
        mask_below = mask_below + DIST_W'(dut.mask_reg[j]);
      end
      ptr_dist = dut.mask_reg[i] ? mask_below : mask_ones + DIST_W'(i);
    end

    // The longest wait is reachable: N-1 advancing grants to others.
    c_longest_wait :
    cover property (@(posedge clk) !rst && wait_cnt_reg == WAIT_W'(N - 1) && grant[i] && advance);
    a_no_starvation :
    assert property (@(posedge clk) rst || wait_cnt_reg < WAIT_W'(N));
    l_wait_distance :
    assert property (@(posedge clk) rst || !req[i] ||
                     DIST_W'(wait_cnt_reg) + ptr_dist <= DIST_W'(N - 1));
    a_served_in_n :
    assert property (@(posedge clk) rst || serve_cnt_reg < WAIT_W'(N));
    l_serve_distance :
    assert property (@(posedge clk) rst || !req[i] ||
                     DIST_W'(serve_cnt_reg) + ptr_dist <= DIST_W'(N - 1));
  end

endmodule

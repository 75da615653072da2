// nh_cg_reg_prop: formal equivalence wrapper of the two views of nh_cg_reg.
// Instantiates the gated view (ENABLE_MODEL 0: clock gate latch and a
// register on the gated clock) and the enable view (ENABLE_MODEL 1) on one
// clock, enable and data. clk, en and d are free inputs: each formal step
// may change any of them, so every pattern of enable and data changes
// against both clock phases is covered at step resolution. The only
// assumptions are the formal start (clk low until its first rising edge,
// both registers holding the same unknown word, as the cell has no reset).
// Properties: the two views show the same q at every step, and once a word
// has been loaded each view holds the word of the last rising edge of clk
// with en high (a reference register kept here), i.e. q takes d at such an
// edge and holds at every other edge and between edges.
module nh_cg_reg_prop #(
    parameter int W = 4
) (
    // Free-running clock, free enable and data
    input logic         clk,
    input logic         en,
    input logic [W-1:0] d
);

  logic [W-1:0] q_gated;
  logic [W-1:0] q_enable;

  nh_cg_reg #(
      .W           (W),
      .ENABLE_MODEL(0)
  ) u_gated (
      .clk(clk),
      .en (en),
      .d  (d),
      .q  (q_gated)
  );

  nh_cg_reg #(
      .W           (W),
      .ENABLE_MODEL(1)
  ) u_enable (
      .clk(clk),
      .en (en),
      .d  (d),
      .q  (q_enable)
  );

  // -------------------------------------------------------------------------
  // Formal start: until the first rising edge of clk, clk is low (so no edge
  // is seen from an unknown earlier clock level) and both views hold the
  // same unknown word.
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
      m_start_low : assume (!clk);
      m_start_same : assume (q_gated == q_enable);
    end
  end

  // -------------------------------------------------------------------------
  // Reference register: the word of the last edge with en high.
  // -------------------------------------------------------------------------
  logic         loaded_reg;
  logic [W-1:0] ref_reg;

  initial begin
    loaded_reg = 1'b0;
  end

  always @(posedge clk) begin
    if (en) begin
      loaded_reg <= 1'b1;
      ref_reg    <= d;
    end
  end

  // -------------------------------------------------------------------------
  // Properties, checked at every formal step
  // -------------------------------------------------------------------------
  always_comb begin
    a_views_equal : assert (q_gated == q_enable);
    if (loaded_reg) begin
      a_gated_load : assert (q_gated == ref_reg);
      a_enable_load : assert (q_enable == ref_reg);
    end
  end

  // -------------------------------------------------------------------------
  // Reachability of the checked situations (cover task)
  // -------------------------------------------------------------------------
  logic loaded_twice_reg;

  initial begin
    loaded_twice_reg = 1'b0;
  end

  always @(posedge clk) begin
    if (en && loaded_reg && d != ref_reg) begin
      loaded_twice_reg <= 1'b1;
    end
  end

  always_comb begin
    // A new word loaded over an older one.
    c_reload : cover (loaded_twice_reg);
    // Clock high with en low, and a different d offered: the word is held.
    c_hold_high : cover (loaded_twice_reg && clk && !en && d != q_gated);
    // en high in the high phase, after an edge that did not load.
    c_en_late : cover (loaded_twice_reg && clk && en && d != q_gated);
  end

endmodule

// nh_vec_eng_rred: row reductions of the VEC stream engine (nh_vec_eng).
// Function: nh_vec_red with the select of its input (the row passes'
// pipeline results first, else A's vectors of RMAX and RSUM or B's of
// LAYERNORM's pass 1), each set's first-vector flag, the row parity per
// pass, the counts of rows fed and results taken, the row of a poisoned
// RMAX or RSUM vector and the gate of the POISON item (it_end): RMAX and
// RSUM end only once the rows before the poisoned one have left the unit.
// Handshakes: pr_valid is always taken; an operand vector is taken
// (red_take) when no pipeline result comes and its set is ready; results
// red_out_valid/red_out_ready (the item take, the drop of the poisoned
// row's result, or always for the row passes and ATT_P1).
// Latency: as nh_vec_red; red_take, pois_hit_r and it_end are
// combinational from the registers and the operands of the cycle.
// Abort: the unit and every register clear in the abort's cycle; the unit
// also clears when a row operation's POISON item is taken.
`include "nh_defs.vh"

module nh_vec_eng_rred #(
    parameter integer VEC_LANES = 32,
    // Derived width (not to be overridden)
    parameter integer TC_W      = $clog2(VEC_LANES + 1)
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    input wire eng_start,
    // Command constants of the running VEC
    input wire k_row,
    input wire k_red,
    input wire k_rmax,
    input wire k_lnorm,
    input wire k_att_p1,
    // Every row is one vector; the command's row count
    input wire k_one,
    input wire [15:0] rows,
    // Engine state: running, poisoned; stream 1 offers a vector
    input wire run,
    input wire pois,
    input wire s1_v,
    // Items: a normal item taken, the POISON item taken, a poison stop by
    // the join or by stream 2 (not through a reduction)
    input wire take_n,
    input wire take_end,
    input wire pois_other,
    // Joined operand vectors of A (index 0) and B (index 1); A's is valid
    input wire a_valid,
    input wire [2*VEC_LANES*32-1:0] c_data,
    input wire [2*VEC_LANES-1:0] c_en,
    input wire [1:0] c_row_end,
    input wire [1:0] c_poison,
    // Pipeline results of the row passes (always taken)
    input wire pr_valid,
    input wire pr_sel,
    input wire [VEC_LANES*32-1:0] pr_data,
    input wire [TC_W-1:0] pr_tcnt,
    input wire pr_last,
    input wire pr_max,
    // Operand vector taken; a poisoned RMAX or RSUM vector taken
    output wire red_take,
    output wire pois_hit_r,
    // RMAX or RSUM row result ready as an item; the item ends the command
    // with POISON; the result taken is the command's last
    output wire red_pre,
    output wire it_end,
    output wire red_last,
    // Row results and the unit's idle
    output wire red_out_valid,
    output wire [31:0] red_out_value,
    output wire red_out_tag,
    output wire red_idle
);

  localparam integer VL = VEC_LANES;

  generate
    if (TC_W != $clog2(VEC_LANES + 1) || VEC_LANES < 4) begin : g_param_check
      $fatal(1, "nh_vec_eng_rred: illegal lane parameters");
    end
  endgenerate

  // Row r uses set r mod 2 (the rows of each pass are in order; the tag is
  // the pass); a row's pass 2 starts after its pass 1 result and the row two
  // later only after its pass 3, so the set is free and the input ready for
  // them (asserted).
  reg [1:0] rfirst_reg;
  // Row parity of the next row into the unit, per pass (0: pass 1, RMAX,
  // RSUM; 1: pass 2)
  reg [1:0] ipar_reg;
  reg [15:0] rfed_reg;
  reg [15:0] rres_reg;
  reg [15:0] prow_reg;
  wire [1:0] red_in_ready;
  wire cr_ln = s1_v && !c_poison[1] && k_lnorm;
  wire cr_valid = (run && k_red && !pois && a_valid) || cr_ln;
  wire red_in_valid = pr_valid || cr_valid;
  wire red_pass = pr_sel && !pr_max;
  wire red_set = ipar_reg[red_pass];
  wire red_row_end = k_row ? c_row_end[1] : (c_row_end[0] || c_poison[0]);
  assign red_take = cr_valid && !pr_valid && red_in_ready[ipar_reg[0]] && !abort_req;
  assign pois_hit_r = red_take && k_red && c_poison[0];
  assign red_pre = k_red && run && red_out_valid && (!pois || (rres_reg < prow_reg));
  wire red_drop = k_red && pois && red_out_valid && (rres_reg == prow_reg) && !abort_req;
  wire red_out_ready = (take_n && k_red) || red_drop || k_row || k_att_p1;
  assign it_end = pois && (!k_red || (rres_reg > prow_reg));
  assign red_last = rres_reg == rows - 16'd1;
  // A poisoned row operation leaves rows open in the unit: it is cleared
  // when the POISON item is taken (its in-flight items have left by then).
  wire red_clr = take_end && k_row;
  reg [VL-1:0] pr_en;
  integer pe;

  always @* begin
    for (pe = 0; pe < VL; pe = pe + 1) begin
      pr_en[pe] = pe < pr_tcnt;
    end
  end

  // The operand vectors of a reduction: A's (RMAX, RSUM) or B's (pass 1)
  wire [VL-1:0] cr_en = k_row ? c_en[VL+:VL] : c_en[0+:VL];
  wire [VL*32-1:0] cr_data = k_row ? c_data[VL*32+:VL*32] : c_data[0+:VL*32];

  nh_vec_red #(
      .LANES(VEC_LANES),
      .TAG_W(1)
  ) u_red (
      .clk      (clk),
      .rst      (rst),
      .abort_req(abort_req || red_clr),
      .idle     (red_idle),
      .in_valid (red_in_valid),
      .in_ready (red_in_ready),
      .in_set   (red_set),
      .in_one   (k_one || k_att_p1),
      .in_free  (k_att_p1),
      .in_op    (pr_sel ? pr_max : k_rmax),
      .in_first (rfirst_reg[red_set]),
      .in_last  (pr_sel ? pr_last : red_row_end),
      .in_en    (pr_sel ? pr_en : cr_en),
      .in_data  (pr_sel ? pr_data : cr_data),
      .in_tag   (red_pass),
      .out_valid(red_out_valid),
      .out_ready(red_out_ready),
      .out_value(red_out_value),
      .out_tag  (red_out_tag)
  );

  wire pr_take = pr_valid && !abort_req;
  integer rs;

  always @(posedge clk) begin
    if (rst || abort_req || eng_start || red_clr) begin
      rfirst_reg <= 2'b11;
      ipar_reg <= 2'b00;
    end else begin
      for (rs = 0; rs < 2; rs = rs + 1) begin
        if (pr_take && (red_set == rs[0])) begin
          rfirst_reg[rs] <= pr_last;
        end else if (red_take && (red_set == rs[0])) begin
          rfirst_reg[rs] <= red_row_end;
        end
      end
      if (pr_take && pr_last) begin
        ipar_reg[red_pass] <= !ipar_reg[red_pass];
      end else if (red_take && red_row_end) begin
        ipar_reg[0] <= !ipar_reg[0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req || eng_start) begin
      rfed_reg <= 16'd0;
      rres_reg <= 16'd0;
    end else begin
      if (red_take && red_row_end && !c_poison[0]) begin
        rfed_reg <= rfed_reg + 16'd1;
      end
      if (red_out_valid && red_out_ready) begin
        rres_reg <= rres_reg + 16'd1;
      end
    end
  end

  // The poisoned RMAX or RSUM row: its result and later ones are dropped
  always @(posedge clk) begin
    if (pois_hit_r) begin
      prow_reg <= rfed_reg;
    end else if (pois_other) begin
      prow_reg <= 16'd0;
    end
  end

endmodule

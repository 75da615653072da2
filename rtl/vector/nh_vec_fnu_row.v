// nh_vec_fnu_row: row path of the function evaluation unit (scalar).
// Function: row_out_y = exp(t), recip(x), rsqrt(x) or x (row_fn) of one
// request, with the segment read from the function-table RAM itself: the
// argument decode (nh_vec_fnu_dec, registers 1 and 2, stalled while its
// read waits), the table read (rd_*, granted beside the working-set
// refills), a delay line of NH_FTAB_RD_LAT registers to the word's arrival
// and the evaluation (nh_vec_fnu_eval, eight registers). Every request makes
// one read, special cases and PASS included, so results leave in request
// order through a fixed pipeline after the grant.
// Handshakes: row_valid/row_ready (row_ready a flop: high while register 1
// is empty; at most one request per two cycles); row_out_valid is a pulse
// with row_out_y, no back-pressure.
// Latency: with the read granted at once, row_out_valid follows the
// accepting cycle by 2 + NH_FTAB_RD_LAT + 8 = 12 cycles.
`include "nh_defs.vh"

module nh_vec_fnu_row (
    input wire clk,
    input wire rst,
    // Row requests
    input wire row_valid,
    output wire row_ready,
    input wire [`NH_FNU_FN_W-1:0] row_fn,
    input wire [31:0] row_x,
    // Table reads
    output wire rd_valid,
    output wire [7:0] rd_addr,
    input wire rd_grant,
    input wire [`NH_SPAD_WORD_W-1:0] rd_data,
    // A row word is due on rd_data in this cycle (checker)
    output wire rd_due,
    // Results in request order
    output wire row_out_valid,
    output wire [31:0] row_out_y
);

  localparam integer DL = `NH_FTAB_RD_LAT;
  localparam integer EVAL_REGS = 8;
  localparam integer SEG_W = `NH_FTAB_SEG_BITS;
  localparam integer TB = `NH_FTAB_TAU_BITS;

  generate
    if (DL < 2 || SEG_W + TB != 23) begin : g_param_check
      $fatal(1, "nh_vec_fnu_row: read latency or table layout not supported");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Registers 1 and 2 (decode) with their valid bits; register 2 holds the
  // read until it is granted
  // -------------------------------------------------------------------------
  reg v1_reg;
  reg v1_next;
  reg v2_reg;
  reg v2_next;
  reg ready_reg;
  wire accept = row_valid && ready_reg;
  wire go = v2_reg && rd_grant;
  wire load2 = v1_reg && (!v2_reg || go);

  always @* begin
    v1_next = accept || (v1_reg && !load2);
    v2_next = load2 || (v2_reg && !go);
  end

  always @(posedge clk) begin
    if (rst) begin
      v1_reg <= 1'b0;
      v2_reg <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      v1_reg <= v1_next;
      v2_reg <= v2_next;
      ready_reg <= !v1_next;
    end
  end

  wire [22:0] frac;
  wire [1:0] region;
  wire [`NH_FNU_CLS_W-1:0] cls;
  wire [31:0] aux;

  nh_vec_fnu_dec u_dec (
      .clk   (clk),
      .en    ({load2, accept}),
      .fn    (row_fn),
      .x     (row_x),
      .frac  (frac),
      .region(region),
      .cls   (cls),
      .aux   (aux)
  );

  assign row_ready = ready_reg;
  assign rd_valid = v2_reg;
  assign rd_addr = {region, frac[22:TB]};

  // -------------------------------------------------------------------------
  // Delay line from the grant to the word's arrival: tau, class and aux
  // -------------------------------------------------------------------------
  wire [31:0] tau_next;

  nh_vec_fnu_tau u_tau (
      .low(frac[TB-1:0]),
      .tau(tau_next)
  );

  reg [DL-1:0] dl_v_reg;
  reg [EVAL_REGS-1:0] ev_v_reg;

  always @(posedge clk) begin
    if (rst) begin
      dl_v_reg <= {DL{1'b0}};
      ev_v_reg <= {EVAL_REGS{1'b0}};
    end else begin
      dl_v_reg <= {dl_v_reg[DL-2:0], go};
      ev_v_reg <= {ev_v_reg[EVAL_REGS-2:0], dl_v_reg[DL-1]};
    end
  end

  // Stage d holds {tau, class, aux} on a clock gated by the valid bit that
  // loads it.
  localparam integer DW = 32 + `NH_FNU_CLS_W + 32;
  wire [DL*DW-1:0] dl_q;
  wire [DL*DW-1:0] dl_in = {dl_q[(DL-1)*DW-1:0], tau_next, cls, aux};
  wire [DL-1:0] dl_load = {dl_v_reg[DL-2:0], go};

  genvar d;
  generate
    for (d = 0; d < DL; d = d + 1) begin : g_dl
      nh_cg_reg #(
          .W(DW)
      ) u_dl_reg (
          .clk(clk),
          .en (dl_load[d]),
          .d  (dl_in[d*DW+:DW]),
          .q  (dl_q[d*DW+:DW])
      );
    end
  endgenerate

  wire [DW-1:0] dl_out = dl_q[(DL-1)*DW+:DW];

  assign rd_due = dl_v_reg[DL-1];

  // -------------------------------------------------------------------------
  // Evaluation: register 1 takes the word in the cycle it arrives
  // -------------------------------------------------------------------------
  nh_vec_fnu_eval u_eval (
      .clk(clk),
      .en ({ev_v_reg[EVAL_REGS-2:0], dl_v_reg[DL-1]}),
      .c0 (rd_data[31:0]),
      .c1 (rd_data[63:32]),
      .tau(dl_out[DW-1-:32]),
      .cls(dl_out[32+:`NH_FNU_CLS_W]),
      .aux(dl_out[31:0]),
      .y  (row_out_y)
  );

  assign row_out_valid = ev_v_reg[EVAL_REGS-1];

endmodule

// nh_vec_att_rd: operand readers of the attention VEC operations.
// Function: three readers (nh_vec_src with nh_vec_unpack), each walking one
// row per start: A0 and A1 (the owner gives A walks to them in turn, so
// that one is started while the other is read) and B; and the owner's state
// read on lane 0. Per lane the state read goes first, then the readers in
// turn (round robin); the owner of the read in the store's request
// register takes the grant.
// Handshakes: s_start only while the reader is idle and read out (the
// owner's rule); u_valid/u_ready per reader (vectors); st_offer/st_take and
// st_grant; ord_valid/ord_take/ord_grant per lane.
// Latency: grant to vector at least NH_SPAD_RD_LAT + 3 cycles.
// Abort: the readers clear in the first cycle; their delay lines empty
// before s_idle rises.
`include "nh_defs.vh"

module nh_vec_att_rd #(
    parameter integer VEC_LANES    = 32,
    parameter integer SPAD_KB      = 512,
    parameter integer VEC_SP_LANES = 4,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W      = $clog2(SPAD_KB * 128),
    parameter integer L            = VEC_SP_LANES
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Walk starts: word address, words, columns and element size per reader
    input wire [2:0] s_start,
    input wire [3*WADDR_W-1:0] s_word,
    input wire [3*17-1:0] s_nwr,
    input wire [3*18-1:0] s_cols,
    input wire [3*2-1:0] s_sz,
    output wire [2:0] s_idle,
    output wire [3*WADDR_W-1:0] s_pois_word,
    // Vectors of the readers
    output wire [2:0] u_valid,
    input wire [2:0] u_ready,
    output wire [3*VEC_LANES*32-1:0] u_data,
    output wire [3*VEC_LANES-1:0] u_en,
    output wire [2:0] u_last,
    output wire [2:0] u_poison,
    // State read of the owner (lane 0)
    input wire st_offer,
    input wire [WADDR_W-1:0] st_addr,
    output wire st_take,
    output wire st_grant,
    // Operand read requests into the store's request registers, per lane
    output wire [L-1:0] ord_valid,
    output wire [L*WADDR_W-1:0] ord_addr,
    input wire [L-1:0] ord_take,
    input wire [L-1:0] ord_grant,
    input wire [L-1:0] vec_rsp_valid,
    input wire [L*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    input wire [L-1:0] vec_rsp_poison,
    // Responses due to the readers
    output wire [L-1:0] rsp_due
);

  localparam integer VL = VEC_LANES;
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer NS = 3;
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);

  generate
    if (L != VEC_SP_LANES || WADDR_W != WADDR_EXP || L < 1) begin : g_param_check
      $fatal(1, "nh_vec_att_rd: illegal lane or scratchpad parameters");
    end
  endgenerate

  wire [NS*L-1:0] s_srd_valid;
  wire [NS*L*WADDR_W-1:0] s_srd_addr;
  reg [NS*L-1:0] s_srd_take;
  reg [NS*L-1:0] s_srd_grant;
  wire [NS*L-1:0] s_due;
  reg st_own_reg;
  assign st_grant = ord_grant[0] && st_own_reg;

  genvar si;
  generate
    for (si = 0; si < NS; si = si + 1) begin : g_walk
      wire b_valid;
      wire b_ready;
      wire [L*WORD_W-1:0] b_data;
      wire b_row_end;
      wire b_last;
      wire b_poison;
      // Row ends: every walk is one row
      /* verilator lint_off UNUSEDSIGNAL */
      wire [L-1:0] b_lanes;
      wire ur_end;
      /* verilator lint_on UNUSEDSIGNAL */

      nh_vec_src #(
          .SPAD_KB     (SPAD_KB),
          .VEC_SP_LANES(VEC_SP_LANES),
          .GROUPS      (0)
      ) u_src (
          .clk           (clk),
          .rst           (rst),
          .abort_req     (abort_req),
          .start         (s_start[si]),
          .st_word       (s_word[si*WADDR_W+:WADDR_W]),
          .st_stride     ({WADDR_W{1'b0}}),
          .st_rows       (16'd1),
          .st_nwr        (s_nwr[si*17+:17]),
          .st_rep        (2'd0),
          .st_seg        (17'd0),
          .st_grp        (4'd1),
          .st_gstride    ({WADDR_W{1'b0}}),
          .idle          (s_idle[si]),
          .srd_valid     (s_srd_valid[si*L+:L]),
          .srd_addr      (s_srd_addr[si*L*WADDR_W+:L*WADDR_W]),
          .srd_take      (s_srd_take[si*L+:L]),
          .srd_grant     (s_srd_grant[si*L+:L]),
          .vec_rsp_valid (vec_rsp_valid),
          .vec_rsp_rdata (vec_rsp_rdata),
          .vec_rsp_poison(vec_rsp_poison),
          .rsp_due       (s_due[si*L+:L]),
          .out_valid     (b_valid),
          .out_ready     (b_ready),
          .out_data      (b_data),
          .out_lanes     (b_lanes),
          .out_row_end   (b_row_end),
          .out_last      (b_last),
          .out_poison    (b_poison),
          .out_pois_word (s_pois_word[si*WADDR_W+:WADDR_W])
      );

      nh_vec_unpack #(
          .VEC_LANES   (VEC_LANES),
          .VEC_SP_LANES(VEC_SP_LANES)
      ) u_unpack (
          .clk        (clk),
          .rst        (rst),
          .abort_req  (abort_req),
          .cfg_load   (s_start[si]),
          .cfg_sz     (s_sz[si*2+:2]),
          .cfg_cols   (s_cols[si*18+:18]),
          .in_valid   (b_valid),
          .in_ready   (b_ready),
          .in_data    (b_data),
          .in_row_end (b_row_end),
          .in_last    (b_last),
          .in_poison  (b_poison),
          .out_valid  (u_valid[si]),
          .out_ready  (u_ready[si]),
          .out_data   (u_data[si*VL*32+:VL*32]),
          .out_en     (u_en[si*VL+:VL]),
          .out_row_end(ur_end),
          .out_last   (u_last[si]),
          .out_poison (u_poison[si])
      );
    end
  endgenerate

  // Read port per lane: the state read (lane 0, start phase) first, then
  // the readers in turn; the owner of the request register takes the grant.
  genvar j;
  generate
    for (j = 0; j < L; j = j + 1) begin : g_port
      reg [1:0] turn_reg;
      reg [1:0] own_reg;
      reg [1:0] sel;
      reg [WADDR_W-1:0] sel_addr;
      wire [NS-1:0] want = {s_srd_valid[2*L+j], s_srd_valid[L+j], s_srd_valid[j]};
      wire st_here = (j == 0) && st_offer;
      integer k;

      always @* begin
        if (want[turn_reg]) begin
          sel = turn_reg;
        end else if (want[(turn_reg==2'd2)?2'd0 : turn_reg+2'd1]) begin
          sel = (turn_reg == 2'd2) ? 2'd0 : turn_reg + 2'd1;
        end else begin
          sel = (turn_reg == 2'd0) ? 2'd2 : turn_reg - 2'd1;
        end
      end

      always @* begin
        case (sel)
          2'd1: sel_addr = s_srd_addr[L*WADDR_W+j*WADDR_W+:WADDR_W];
          2'd2: sel_addr = s_srd_addr[2*L*WADDR_W+j*WADDR_W+:WADDR_W];
          default: sel_addr = s_srd_addr[j*WADDR_W+:WADDR_W];
        endcase
      end

      always @* begin
        for (k = 0; k < NS; k = k + 1) begin
          s_srd_take[k*L+j] = ord_take[j] && !st_here && (sel == k[1:0]);
          s_srd_grant[k*L+j] = ord_grant[j] && (own_reg == k[1:0]) &&
              !((j == 0) && st_own_reg);
        end
      end

      always @(posedge clk) begin
        if (rst || abort_req) begin
          turn_reg <= 2'd0;
        end else if (ord_take[j] && !st_here) begin
          turn_reg <= (sel == 2'd2) ? 2'd0 : sel + 2'd1;
        end
      end

      always @(posedge clk) begin
        if (ord_take[j]) begin
          own_reg <= sel;
        end
      end

      assign ord_valid[j] = st_here || (|want);
      assign ord_addr[j*WADDR_W+:WADDR_W] = st_here ? st_addr : sel_addr;
    end
  endgenerate

  assign st_take = ord_take[0] && st_offer;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      st_own_reg <= 1'b0;
    end else if (ord_take[0]) begin
      st_own_reg <= st_offer;
    end
  end

  assign rsp_due = s_due[0+:L] | s_due[L+:L] | s_due[2*L+:L];

endmodule

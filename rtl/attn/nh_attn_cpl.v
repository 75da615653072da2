// nh_attn_cpl: completion tracking of the attention sequencer. One FIFO
// (nh_fifo_flop, four entries) per owned engine of the command (K_CHAN,
// V_CHAN, ARRAY, VECTOR) holds the type, last-chunk flag and head of each
// sub-command issued to it; each engine completes in order, so its
// cpl_valid pops the oldest entry, which names the 16-bit completion counter
// of its type that advances. Also finds the first nonzero status of the
// cycle (lowest port first) and whether it is a failed low-plane fetch.
// Latency: counters one cycle after cpl_valid; the status outputs in the
// cpl_valid cycle. Handshakes: push only with room (the scheduler picks
// only then).
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_cpl (
    // Clock, reset, clear at a command start or an abort
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       clear,
    input  wire                       run,
    // Owned DMA channels of the command
    input  wire [                1:0] k_chan,
    input  wire [                1:0] v_chan,
    // Issued sub-commands (one logical port at a time)
    input  wire [                3:0] push,
    input  wire [ `NH_AT_TYPE_W+4:0] push_data,
    output wire [                3:0] room,
    // Engine completions
    input  wire [   `NH_AT_OWN_W-1:0] att_cpl_valid,
    input  wire [`NH_AT_OWN_W*8-1:0] att_cpl_status,
    // Summary of this cycle
    output wire                       outstanding,
    output wire                       any_pop,
    output reg                        any_err,
    output reg  [       `NH_ST_W-1:0] first_st,
    output reg                        kl_axi_err,
    output wire [                3:0] err_head,
    // Completion counters
    output reg  [               15:0] k_c,
    output reg  [               15:0] kl_c,
    output reg  [               15:0] v_c,
    // MANY: K chunks completed on V_CHAN and V chunks on K_CHAN (the odd
    // chunks, which alternate between the two channels)
    output reg  [               15:0] k2_c,
    output reg  [               15:0] v2_c,
    output reg  [               15:0] vl_c,
    output reg  [               15:0] a_c,
    output reg  [               15:0] la_c,
    output reg  [               15:0] pv_c,
    output reg  [               15:0] pvl_c,
    output reg  [               15:0] la_last_c,
    output reg  [               15:0] p1_c,
    output reg  [               15:0] r1_c,
    output reg  [               15:0] p2h_c,
    output reg  [               15:0] flag_c,
    output reg  [               15:0] p2u_c,
    output reg  [               15:0] imp_c,
    output reg  [               15:0] ts_c
);

  localparam integer TW = `NH_AT_TYPE_W;
  localparam integer FW = TW + 1 + 4;  // FIFO entry: type, last, head
  localparam integer PK = 0;  // logical ports: K_CHAN, V_CHAN, ARRAY, VECTOR
  localparam integer PV = 1;
  localparam integer PA = 2;
  localparam integer PE = 3;
  localparam integer E_ARRAY = 4;
  localparam integer E_VECTOR = 5;
  localparam [15:0] ONE = 16'd1;

  wire [2:0] port_eng[0:3];
  assign port_eng[PK] = {1'b0, k_chan};
  assign port_eng[PV] = {1'b0, v_chan};
  assign port_eng[PA] = E_ARRAY[2:0];
  assign port_eng[PE] = E_VECTOR[2:0];

  wire [3:0] f_valid;
  wire [3:0] f_pop;
  wire [FW-1:0] f_out[0:3];
  wire [2:0] f_cnt[0:3];

  genvar gp;
  generate
    for (gp = 0; gp < 4; gp = gp + 1) begin : g_fifo
      assign f_pop[gp] = att_cpl_valid[port_eng[gp]] & f_valid[gp] & run;
      nh_fifo_flop #(
          .W    (FW),
          .DEPTH(4)
      ) u_fifo (
          .clk    (clk),
          .rst    (rst | clear),
          .s_valid(push[gp]),
          .s_ready(room[gp]),
          .s_data (push_data),
          .m_valid(f_valid[gp]),
          .m_ready(f_pop[gp]),
          .m_data (f_out[gp]),
          .count  (f_cnt[gp])
      );
    end
  endgenerate

  assign outstanding = (|f_valid);
  assign any_pop = (|f_pop);
  wire unused_cnt = ^{f_cnt[0], f_cnt[1], f_cnt[2], f_cnt[3]};

  // Completed types this cycle (each FIFO pops at most one entry)
  wire [TW-1:0] ty_k = f_out[PK][FW-1-:TW];
  wire [TW-1:0] ty_v = f_out[PV][FW-1-:TW];
  wire [TW-1:0] ty_a = f_out[PA][FW-1-:TW];
  wire [TW-1:0] ty_e = f_out[PE][FW-1-:TW];
  wire last_a = f_out[PA][4];
  assign err_head = f_out[PK][3:0];
  wire [7:0] st_k = att_cpl_status[port_eng[PK]*8+:8];
  wire [7:0] st_v = att_cpl_status[port_eng[PV]*8+:8];
  wire [7:0] st_a = att_cpl_status[port_eng[PA]*8+:8];
  wire [7:0] st_e = att_cpl_status[port_eng[PE]*8+:8];

  // First nonzero status in completion order (lowest port first within a
  // cycle).
  always @* begin
    any_err = 1'b0;
    first_st = `NH_ST_OK;
    kl_axi_err = 1'b0;
    if (f_pop[PK] && st_k != `NH_ST_OK) begin
      any_err = 1'b1;
      first_st = st_k;
      kl_axi_err = (ty_k == `NH_AT_KL) && (st_k == `NH_ST_AXI_SLVERR ||
          st_k == `NH_ST_AXI_DECERR || st_k == `NH_ST_AXI_TIMEOUT);
    end else if (f_pop[PV] && st_v != `NH_ST_OK) begin
      any_err = 1'b1;
      first_st = st_v;
    end else if (f_pop[PA] && st_a != `NH_ST_OK) begin
      any_err = 1'b1;
      first_st = st_a;
    end else if (f_pop[PE] && st_e != `NH_ST_OK) begin
      any_err = 1'b1;
      first_st = st_e;
    end
  end

  wire pop_la_last = f_pop[PA] & (ty_a == `NH_AT_LA) & last_a;

  always @(posedge clk) begin
    if (rst || clear) begin
      k_c <= 16'd0;
      kl_c <= 16'd0;
      v_c <= 16'd0;
      k2_c <= 16'd0;
      v2_c <= 16'd0;
      vl_c <= 16'd0;
      a_c <= 16'd0;
      la_c <= 16'd0;
      pv_c <= 16'd0;
      pvl_c <= 16'd0;
      la_last_c <= 16'd0;
      p1_c <= 16'd0;
      r1_c <= 16'd0;
      p2h_c <= 16'd0;
      flag_c <= 16'd0;
      p2u_c <= 16'd0;
      imp_c <= 16'd0;
      ts_c <= 16'd0;
    end else begin
      if (f_pop[PK]) begin
        case (ty_k)
          `NH_AT_KL: kl_c <= kl_c + ONE;
          `NH_AT_V: v2_c <= v2_c + ONE;
          default: k_c <= k_c + ONE;
        endcase
      end
      if (f_pop[PV]) begin
        case (ty_v)
          `NH_AT_VL: vl_c <= vl_c + ONE;
          `NH_AT_K: k2_c <= k2_c + ONE;
          default: v_c <= v_c + ONE;
        endcase
      end
      if (f_pop[PA]) begin
        case (ty_a)
          `NH_AT_A: a_c <= a_c + ONE;
          `NH_AT_LA: la_c <= la_c + ONE;
          `NH_AT_PV: pv_c <= pv_c + ONE;
          default: pvl_c <= pvl_c + ONE;
        endcase
      end
      if (pop_la_last) la_last_c <= la_last_c + ONE;
      if (f_pop[PE]) begin
        case (ty_e)
          `NH_AT_P1: p1_c <= p1_c + ONE;
          `NH_AT_R1: r1_c <= r1_c + ONE;
          `NH_AT_P2H: p2h_c <= p2h_c + ONE;
          `NH_AT_FLAG: flag_c <= flag_c + ONE;
          `NH_AT_P2U: p2u_c <= p2u_c + ONE;
          `NH_AT_TS: ts_c <= ts_c + ONE;
          default: imp_c <= imp_c + ONE;
        endcase
      end
    end
  end

endmodule

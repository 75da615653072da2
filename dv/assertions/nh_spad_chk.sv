// nh_spad_chk: concurrent assertions on the client lanes and control
// outputs of nh_spad (bound to every nh_spad instance).
// Checked: a lane is granted only while it requests and never before
// spad_init_done; every accepted read answers exactly NH_SPAD_RD_LAT cycles
// later and no response comes otherwise; spad_init_done stays high; fault
// events are scratchpad ECC sources and match the counter pulses; inj_done
// follows an armed injection.
`include "nh_defs.vh"

module nh_spad_chk #(
    parameter integer LANES = 15
) (
    input wire                 clk,
    input wire                 rst,
    input wire [    LANES-1:0] lane_valid,
    input wire [    LANES-1:0] lane_ready,
    input wire [    LANES-1:0] lane_write,
    input wire [    LANES-1:0] lane_rsp_valid,
    input wire                 spad_init_done,
    input wire                 flt_valid,
    input wire [`NH_FLT_W-1:0] flt_src,
    input wire                 ecc_sbe,
    input wire                 ecc_dbe,
    input wire                 inj_done,
    input wire                 inj_armed
);

  // The properties hold from the first reset on: before it, the design
  // and this checker's bookkeeping hold random initial values.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  // A reset synchronizer starts from random flops and may show one or two
  // false reset cycles: the reset counts once held for three cycles.
  logic [1:0] reset_seen_hist;

  initial begin
    reset_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    reset_seen_hist <= {reset_seen_hist[0], rst};
    if (rst && (reset_seen_hist == 2'b11)) begin
      reset_seen <= 1'b1;
    end
  end

  localparam integer LAT = `NH_SPAD_RD_LAT;

  // Cycles since reset, saturating at LAT, so $past never reaches into
  // reset.
  int unsigned since_rst;
  always @(posedge clk) begin
    if (rst) begin
      since_rst <= 0;
    end else if (since_rst < LAT) begin
      since_rst <= since_rst + 1;
    end
  end

  wire [LANES-1:0] read_accept = lane_valid & lane_ready & ~lane_write;

  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) (lane_ready & ~lane_valid) == '0);

  a_no_grant_before_init :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !spad_init_done |-> lane_ready == '0);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) spad_init_done |=> spad_init_done);

  a_rsp_latency :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) since_rst >= LAT |-> lane_rsp_valid == $past(
      read_accept, LAT
  ));

  a_flt_src :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      flt_valid |-> (flt_src == `NH_FLT_SPAD_SBE || flt_src == `NH_FLT_SPAD_DBE));

  a_flt_matches_pulses :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
      flt_valid == (ecc_sbe || ecc_dbe) && !(ecc_sbe && ecc_dbe));

  a_flt_dbe_src :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ecc_dbe |-> flt_src == `NH_FLT_SPAD_DBE);

  a_inj_done_armed :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) inj_done |-> $past(inj_armed));

  c_all_lanes_read :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) read_accept == {LANES{1'b1}});

  c_dbe_event :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) ecc_dbe);

endmodule

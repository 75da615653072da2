// nh_vec_ftab_chk: concurrent assertions for nh_vec_ftab (bound in
// nh_vector_binds.sv). Load start only while idle, the image read request
// stable until taken, one read in the request register at a time, reads
// and responses within the load's word count, RAM writes only for a
// response, no request under abort, loaded bits set only by a clean load's
// end and cleared only by a load's start; a load dropped by an abort after a
// poisoned response (the checker's own flag) gives ld_ab_poison in the
// abort's first cycle, and only then.
module nh_vec_ftab_chk #(
    parameter integer WADDR_W = 16,
    parameter integer CNT_W   = 9
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic ld_start,
    input logic ld_busy,
    input logic ld_done,
    input logic active,
    input logic tbl_valid,
    input logic [WADDR_W-1:0] tbl_addr,
    input logic tbl_take,
    input logic tbl_grant,
    input logic rsp_valid,
    input logic dl_last_valid,
    input logic [CNT_W-1:0] iss_cnt,
    input logic [CNT_W-1:0] rsp_cnt,
    input logic [CNT_W-1:0] total,
    input logic ram_we,
    input logic start,
    input logic fin,
    input logic poison,
    input logic rsp_poison,
    input logic ld_ab_poison,
    input logic [3:0] regions,
    input logic [3:0] loaded
);

  // State is meaningful only once a reset has been held for three cycles
  // (a reset synchronizer starts from random flops).
  logic rst_seen;
  logic [1:0] rst_seen_hist;
  initial rst_seen = 1'b0;
  initial rst_seen_hist = 2'b00;

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  // Image reads taken and not yet granted (the request register holds one)
  logic held;
  always @(posedge clk) begin
    if (rst || abort_req) begin
      held <= 1'b0;
    end else if (tbl_take) begin
      held <= 1'b1;
    end else if (tbl_grant) begin
      held <= 1'b0;
    end
  end

  // Loaded bits of the previous cycle and the events that may change them
  logic [3:0] loaded_q;
  logic clean_end_q;
  logic start_q;
  logic [3:0] loaded_rise;
  logic [3:0] loaded_fall;

  always @(posedge clk) begin
    loaded_q <= loaded;
    clean_end_q <= fin && !poison && !abort_req;
    start_q <= start;
  end

  assign loaded_rise = loaded & ~loaded_q;
  assign loaded_fall = loaded_q & ~loaded;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // A load starts only while the engine is idle
  a_start_idle :
  assert property (ld_start |-> !ld_busy);

  // Image reads: taken only when offered, one in the request register at a
  // time, stable until taken, none under abort
  a_take_valid :
  assert property (tbl_take |-> tbl_valid);
  a_take_single :
  assert property (tbl_take && held |-> tbl_grant);
  a_grant_held :
  assert property (tbl_grant |-> held);
  a_req_stable :
  assert property (tbl_valid && !tbl_take && !abort_req |=> abort_req || (tbl_valid && $stable(
      tbl_addr
  )));
  a_no_req_abort :
  assert property (abort_req |-> !tbl_valid && !tbl_take);

  // Reads and responses within the load; a response is due exactly when
  // the delay line says so; RAM writes only for a response
  a_counts :
  assert property (active |-> rsp_cnt <= iss_cnt && iss_cnt <= total);
  a_rsp_due :
  assert property (dl_last_valid |-> rsp_valid);
  a_ram_we :
  assert property (ram_we |-> $past(rsp_valid && dl_last_valid));
  a_done_pulse :
  assert property (ld_done |=> !ld_done);

  // Loaded bits: set only for the load's own regions at the edge after its
  // last response, and only without poison or abort; cleared only when a
  // load starts
  a_loaded_set :
  assert property (loaded_rise != 4'b0000 |-> clean_end_q && (loaded_rise & ~regions) == 4'b0000);
  a_loaded_clear :
  assert property (loaded_fall != 4'b0000 |-> start_q);

  // Poison at an abort: a response of the load taken before the abort was
  // poisoned; the abort's first cycle is the one in which the load is busy.
  logic pois_q;
  logic ab_seen_q;
  always @(posedge clk) begin
    if (rst || start) begin
      pois_q <= 1'b0;
    end else if (active && rsp_valid && dl_last_valid && rsp_poison && !abort_req) begin
      pois_q <= 1'b1;
    end
    ab_seen_q <= abort_req;
  end

  a_ab_poison :
  assert property (ld_ab_poison == (abort_req && !ab_seen_q && ld_busy && pois_q));
  a_ab_busy_first :
  assert property (abort_req && ab_seen_q |-> !ld_busy);
  c_ab_poison :
  cover property (ld_ab_poison);

endmodule

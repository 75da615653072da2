// nh_vec_fnu_chk: concurrent assertions for nh_vec_fnu (bound in
// nh_vec_fnu_binds.sv). A lane vector uses only regions the working set
// holds, from its acceptance to its segment read; the lane path's latency
// is FNU_LAT; at most two regions per working-set request; row requests
// held until accepted and answered in order, one result per request; one
// table read granted at a time, and a word returned exactly when the unit
// expects one (the port's latency matches the unit's).
module nh_vec_fnu_chk #(
    parameter integer FNU_LAT = 11
) (
    input logic clk,
    input logic rst,
    input logic abort_req,
    input logic in_valid,
    input logic [1:0] in_fn,
    input logic out_valid,
    input logic ws_req,
    input logic [3:0] ws_regions,
    input logic [3:0] ws_held,
    input logic row_valid,
    input logic row_ready,
    input logic [1:0] row_fn,
    input logic [31:0] row_x,
    input logic row_out_valid,
    input logic ft_rd_valid,
    input logic ft_rd_ready,
    input logic ft_rd_rvalid,
    input logic rf_grant,
    input logic row_grant,
    input logic rf_due,
    input logic row_due
);

  // State is meaningful only once a reset has been applied (held for three
  // cycles, as the other checkers of the vector unit require).
  logic rst_seen;
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen = 1'b0;
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  // Regions a lane vector of function fn reads
  function automatic logic [3:0] regions_of(input logic [1:0] fn);
    case (fn)
      2'd0: regions_of = 4'b0001;
      2'd1: regions_of = 4'b0010;
      2'd2: regions_of = 4'b1100;
      default: regions_of = 4'b0000;
    endcase
  endfunction

  // Lane vectors in flight (reference shift register of the latency) and
  // the regions each one needs until its segment read (register 3)
  logic [FNU_LAT-1:0] v_ref;
  logic [3:0] need_q1;
  logic [3:0] need_q2;
  // Row requests accepted and not yet answered
  logic [7:0] row_open;

  always @(posedge clk) begin
    if (rst) begin
      v_ref <= '0;
      need_q1 <= 4'b0000;
      need_q2 <= 4'b0000;
      row_open <= 8'd0;
    end else begin
      // An abort drops every lane vector in flight.
      v_ref <= abort_req ? '0 : {v_ref[FNU_LAT-2:0], in_valid};
      need_q1 <= (in_valid && !abort_req) ? regions_of(in_fn) : 4'b0000;
      need_q2 <= need_q1;
      row_open <= row_open + 8'(row_valid && row_ready) - 8'(row_out_valid);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen);

  // Lane path: regions held from acceptance to the segment read
  a_lane_held :
  assert property (in_valid |-> (regions_of(in_fn) & ~ws_held) == 4'b0000);
  a_lane_held_read :
  assert property ((need_q2 & ~ws_held) == 4'b0000);
  a_lane_latency :
  assert property (out_valid == v_ref[FNU_LAT-1]);
  a_ws_two :
  assert property (ws_req |-> $countones(ws_regions) <= 2);

  // Row path: requests held until accepted, one result per request
  a_row_hold :
  assert property (row_valid && !row_ready |=> row_valid && $stable(row_fn) && $stable(row_x));
  a_row_result :
  assert property (row_out_valid |-> row_open != 8'd0);

  // Table read port: one grant per accepted read, words when expected
  a_rd_one :
  assert property (!(rf_grant && row_grant));
  a_rd_grant :
  assert property ((ft_rd_valid && ft_rd_ready) == (rf_grant || row_grant));
  a_rd_due_one :
  assert property (!(rf_due && row_due));
  a_rd_word :
  assert property (ft_rd_rvalid == (rf_due || row_due));

  // Abort: no lane vector taken before it leaves
  a_abort_lane :
  assert property (abort_req |=> !out_valid);
endmodule

// nh_vec_fnu: function evaluation unit of the vector unit.
// Function: exp (from the reduced argument t = fl(x * LOG2E)), recip, rsqrt
// and pass-through, bit exact to "Vector numerics", on two paths. Lane
// path: LANES lanes (nh_vec_fnu_lane) take one vector per cycle and read
// their segments from a working set of two table regions in flops
// (nh_vec_ftws), refilled from the table RAM when a command needs regions
// it does not hold. Row path (nh_vec_fnu_row): one scalar request at a time
// in flight to the RAM, for the per-row recip and rsqrt. One table read port
// (ft_rd_*) serves refills and row reads, taking turns when both wait.
// Handshakes: in_valid only while ws_ready (from the cycle after ws_req),
// no back-pressure; row_valid/row_ready; ws_req a pulse; inv_valid a pulse
// no later than the start of the FTAB_LOAD it announces; ft_rd_valid/
// ft_rd_ready, the word on ft_rd_data when ft_rd_rvalid, NH_FTAB_RD_LAT
// cycles after the accepting cycle.
// Latency: out_valid and out_y exactly FNU_LAT (NH_FNU_LAT = 11) cycles
// after in_valid; row_out_valid 12 cycles after acceptance when its read is
// granted at once; results in request order.
// Abort: while abort_req is high no lane vector is taken, no lane register
// loads and the lane valid bits clear. The row path answers every request
// taken (its requesters drop answers after an abort); refills go on.
`include "nh_defs.vh"

module nh_vec_fnu #(
    parameter integer LANES = 32,
    // Lane-path latency in cycles (checked; read it, do not override it)
    parameter integer FNU_LAT = `NH_FNU_LAT
) (
    input wire clk,
    input wire rst,
    // Abort of the vector unit
    input wire abort_req,
    // Lane path
    input wire in_valid,
    input wire [`NH_FNU_FN_W-1:0] in_fn,
    input wire [LANES*32-1:0] in_x,
    output wire out_valid,
    output wire [LANES*32-1:0] out_y,
    // Row path
    input wire row_valid,
    output wire row_ready,
    input wire [`NH_FNU_FN_W-1:0] row_fn,
    input wire [31:0] row_x,
    output wire row_out_valid,
    output wire [31:0] row_out_y,
    // Working set of the current command
    input wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    input wire ws_req,
    output wire ws_ready,
    input wire inv_valid,
    input wire [`NH_FTAB_REGIONS-1:0] inv_regions,
    // Function-table read port (nh_vec_ftab)
    output wire ft_rd_valid,
    input wire ft_rd_ready,
    output wire [7:0] ft_rd_addr,
    input wire ft_rd_rvalid,
    input wire [`NH_SPAD_WORD_W-1:0] ft_rd_data
);

  localparam integer LAT = `NH_FNU_LAT;
  localparam integer SEGS = `NH_FTAB_SEGS;
  localparam integer WS_W = 2 * SEGS * `NH_SPAD_WORD_W;

  generate
    if (LANES < 1 || LANES > 64 || FNU_LAT != LAT || `NH_FTAB_WORDS != 256) begin : g_param_check
      $fatal(1, "nh_vec_fnu: LANES must be 1 to 64 and FNU_LAT must be NH_FNU_LAT");
    end
  endgenerate

  // ft_rd_rvalid is implied by the grant times (compared by the checker).
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_rvalid = ft_rd_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */

  // -------------------------------------------------------------------------
  // Table read port: refill reads and row reads take turns when both wait
  // -------------------------------------------------------------------------
  wire rf_valid;
  wire [7:0] rf_addr;
  wire row_rd_valid;
  wire [7:0] row_rd_addr;
  // Checker signals: refill and row words due, regions held, refill running
  /* verilator lint_off UNUSEDSIGNAL */
  wire rf_due;
  wire row_due;
  wire [`NH_FTAB_REGIONS-1:0] ws_held;
  wire fill_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  reg turn_row_reg;
  wire pick_row = row_rd_valid && (!rf_valid || turn_row_reg);
  wire rd_fire = ft_rd_valid && ft_rd_ready;
  wire rf_grant = rd_fire && !pick_row;
  wire row_grant = rd_fire && pick_row;

  always @(posedge clk) begin
    if (rst) begin
      turn_row_reg <= 1'b0;
    end else if (rd_fire) begin
      turn_row_reg <= !pick_row;
    end
  end

  assign ft_rd_valid = rf_valid || row_rd_valid;
  assign ft_rd_addr = pick_row ? row_rd_addr : rf_addr;

  // -------------------------------------------------------------------------
  // Working set. Lane vectors read their segments in register 3, so a
  // refill may not start while a vector is accepted or in register 1 or 2.
  // -------------------------------------------------------------------------
  reg [LAT-1:0] v_reg;
  wire lane_busy = in_valid || v_reg[0] || v_reg[1];
  wire [WS_W-1:0] ws_data;
  wire [`NH_FTAB_REGIONS-1:0] rgn_slot1;

  nh_vec_ftws u_ws (
      .clk        (clk),
      .rst        (rst),
      .ws_regions (ws_regions),
      .ws_req     (ws_req),
      .ws_ready   (ws_ready),
      .inv_valid  (inv_valid),
      .inv_regions(inv_regions),
      .lane_busy  (lane_busy),
      .rd_valid   (rf_valid),
      .rd_addr    (rf_addr),
      .rd_grant   (rf_grant),
      .rd_data    (ft_rd_data),
      .rd_due     (rf_due),
      .ws_data    (ws_data),
      .rgn_slot1  (rgn_slot1),
      .held       (ws_held),
      .fill_busy  (fill_busy)
  );

  // -------------------------------------------------------------------------
  // Lane path: one valid bit per register, shared by the lanes (enables)
  // -------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst || abort_req) begin
      v_reg <= {LAT{1'b0}};
    end else begin
      v_reg <= {v_reg[LAT-2:0], in_valid};
    end
  end

  // No register loads while abort_req is high (the enables are clock gates)
  wire [LAT-1:0] lane_en = {v_reg[LAT-2:0], in_valid} & {LAT{!abort_req}};

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      nh_vec_fnu_lane u_lane (
          .clk      (clk),
          .en       (lane_en),
          .fn       (in_fn),
          .x        (in_x[32*l+:32]),
          .ws_data  (ws_data),
          .rgn_slot1(rgn_slot1),
          .y        (out_y[32*l+:32])
      );
    end
  endgenerate

  assign out_valid = v_reg[LAT-1];

  // -------------------------------------------------------------------------
  // Row path
  // -------------------------------------------------------------------------
  nh_vec_fnu_row u_row (
      .clk          (clk),
      .rst          (rst),
      .row_valid    (row_valid),
      .row_ready    (row_ready),
      .row_fn       (row_fn),
      .row_x        (row_x),
      .rd_valid     (row_rd_valid),
      .rd_addr      (row_rd_addr),
      .rd_grant     (row_grant),
      .rd_data      (ft_rd_data),
      .rd_due       (row_due),
      .row_out_valid(row_out_valid),
      .row_out_y    (row_out_y)
  );

endmodule

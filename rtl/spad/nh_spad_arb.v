// nh_spad_arb: request crossbar of the scratchpad: per-bank arbitration over
// all client lanes and the scrubber, and the request multiplexer into each
// bank. Lane l addresses bank addr[B-1:0] ^ addr[2B-1:B], row addr >> B.
// Per bank, nh_arb_prio_rr picks among the lanes that request it (highest
// lane_prio wins, round robin within a level); the scrubber is granted only
// in a cycle with no lane request on its bank. A bank grants nothing before
// init_done, nothing while port_busy (its RAM port is taken by a
// read-modify-write write-back next cycle), and no RAM read (read, partial
// write, scrub) while read_busy (an ECC event in its S4 or its queue).
// Latency: combinational; lane_ready is the grant of this cycle and the
// gnt_* fields are registered by the bank (crossbar request register).
// Handshakes: lane_ready[l] only with lane_valid[l]; at most one grant per
// bank and cycle.
`include "nh_defs.vh"

module nh_spad_arb #(
    parameter integer BANKS   = 16,
    parameter integer LANES   = 15,
    parameter integer WADDR_W = 16
) (
    // Clock and reset
    input  wire                                     clk,
    input  wire                                     rst,
    // Zero sweep finished
    input  wire                                     init_done,
    // Lane requests
    input  wire [                        LANES-1:0] lane_valid,
    output wire [                        LANES-1:0] lane_ready,
    input  wire [                        LANES-1:0] lane_write,
    input  wire [                LANES*WADDR_W-1:0] lane_addr,
    input  wire [        LANES*`NH_SPAD_WORD_W-1:0] lane_wdata,
    input  wire [        LANES*`NH_SPAD_MASK_W-1:0] lane_wmask,
    input  wire [                      LANES*2-1:0] lane_prio,
    input  wire [                      LANES*3-1:0] lane_client,
    // Scrubber request
    input  wire                                     scrub_req,
    input  wire [                $clog2(BANKS)-1:0] scrub_bank,
    input  wire [        WADDR_W-$clog2(BANKS)-1:0] scrub_row,
    output wire                                     scrub_gnt,
    // Bank state that blocks grants
    input  wire [                        BANKS-1:0] port_busy,
    input  wire [                        BANKS-1:0] read_busy,
    // Granted access per bank, to the bank's request register
    output wire [                        BANKS-1:0] gnt_valid,
    output wire [                        BANKS-1:0] gnt_scrub,
    output wire [                        BANKS-1:0] gnt_write,
    output wire [        BANKS*`NH_SPAD_MASK_W-1:0] gnt_wmask,
    output wire [BANKS*(WADDR_W-$clog2(BANKS))-1:0] gnt_row,
    output wire [        BANKS*`NH_SPAD_WORD_W-1:0] gnt_wdata,
    output wire [          BANKS*$clog2(LANES)-1:0] gnt_lane,
    output wire [                      BANKS*3-1:0] gnt_client
);

  localparam integer BANK_W = $clog2(BANKS);
  localparam integer ROW_W = WADDR_W - BANK_W;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer DATA_W = `NH_SPAD_WORD_W;
  localparam integer MASK_W = `NH_SPAD_MASK_W;
  localparam integer CLIENT_W = 3;
  localparam integer PRIO_W = 2;

  generate
    if (BANKS < 2 || (1 << BANK_W) != BANKS || LANES < 2 || WADDR_W < 2 * BANK_W)
    begin : g_check_params
      $fatal(1, "nh_spad_arb: BANKS a power of two >= 2, LANES >= 2, WADDR_W >= 2*log2(BANKS)");
    end
  endgenerate

  // Per lane: bank, row and whether the access is a full write (a full
  // write does not read the RAM, so read_busy does not hold it).
  wire [ LANES*BANK_W-1:0] lane_bank;
  wire [  LANES*ROW_W-1:0] lane_row;
  wire [        LANES-1:0] lane_full;
  // Per bank: grants (lane-major within a bank).
  wire [BANKS*LANES-1:0] bank_grant;
  wire [      BANKS-1:0] bank_scrub_gnt;

  genvar l;
  genvar b;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire [WADDR_W-1:0] addr;
      assign addr = lane_addr[l*WADDR_W+:WADDR_W];
      assign lane_bank[l*BANK_W+:BANK_W] = addr[BANK_W-1:0] ^ addr[2*BANK_W-1:BANK_W];
      assign lane_row[l*ROW_W+:ROW_W] = addr[WADDR_W-1:BANK_W];
      assign lane_full[l] = lane_write[l] && (&lane_wmask[l*MASK_W+:MASK_W]);
    end

    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = b;
      wire [LANES-1:0] req;
      wire [LANES-1:0] req_ok;
      wire [LANES-1:0] grant;
      wire             open;
      reg              write_mux;
      reg  [MASK_W-1:0] wmask_mux;
      reg  [ROW_W-1:0] row_mux;
      reg  [DATA_W-1:0] wdata_mux;
      reg  [LANE_W-1:0] lane_mux;
      reg  [CLIENT_W-1:0] client_mux;
      integer i;

      for (l = 0; l < LANES; l = l + 1) begin : g_req
        assign req[l] = lane_valid[l] && (lane_bank[l*BANK_W+:BANK_W] == BANK_ID);
        assign req_ok[l] = req[l] && open && (lane_full[l] || !read_busy[b]);
      end

      // The bank may grant at all this cycle.
      assign open = init_done && !port_busy[b];

      nh_arb_prio_rr #(
          .N (LANES),
          .PW(PRIO_W)
      ) u_arb (
          .clk    (clk),
          .rst    (rst),
          .req    (req_ok),
          .prio   (lane_prio),
          .grant  (grant),
          .advance(|grant)
      );

      // The scrubber takes a cycle with no lane request on this bank.
      assign bank_scrub_gnt[b] = scrub_req && (scrub_bank == BANK_ID) && open &&
          !read_busy[b] && (req == {LANES{1'b0}});

      // Request multiplexer: AND-OR over the one-hot grant.
      always @* begin
        write_mux  = 1'b0;
        wmask_mux  = {MASK_W{1'b0}};
        row_mux    = {ROW_W{1'b0}};
        wdata_mux  = {DATA_W{1'b0}};
        lane_mux   = {LANE_W{1'b0}};
        client_mux = {CLIENT_W{1'b0}};
        for (i = 0; i < LANES; i = i + 1) begin
          write_mux  = write_mux | (grant[i] & lane_write[i]);
          wmask_mux  = wmask_mux | ({MASK_W{grant[i]}} & lane_wmask[i*MASK_W+:MASK_W]);
          row_mux    = row_mux | ({ROW_W{grant[i]}} & lane_row[i*ROW_W+:ROW_W]);
          wdata_mux  = wdata_mux | ({DATA_W{grant[i]}} & lane_wdata[i*DATA_W+:DATA_W]);
          lane_mux   = lane_mux | ({LANE_W{grant[i]}} & i[LANE_W-1:0]);
          client_mux = client_mux | ({CLIENT_W{grant[i]}} & lane_client[i*CLIENT_W+:CLIENT_W]);
        end
        if (bank_scrub_gnt[b]) begin
          row_mux    = scrub_row;
          client_mux = `NH_SC_SCRUB;
        end
      end

      assign bank_grant[b*LANES+:LANES]     = grant;
      assign gnt_valid[b]                   = (|grant) | bank_scrub_gnt[b];
      assign gnt_scrub[b]                   = bank_scrub_gnt[b];
      assign gnt_write[b]                   = write_mux;
      assign gnt_wmask[b*MASK_W+:MASK_W]    = wmask_mux;
      assign gnt_row[b*ROW_W+:ROW_W]        = row_mux;
      assign gnt_wdata[b*DATA_W+:DATA_W]    = wdata_mux;
      assign gnt_lane[b*LANE_W+:LANE_W]     = lane_mux;
      assign gnt_client[b*CLIENT_W+:CLIENT_W] = client_mux;
    end

    // A lane requests one bank, so its ready is the OR of its grants.
    for (l = 0; l < LANES; l = l + 1) begin : g_ready
      wire [BANKS-1:0] grant_col;
      for (b = 0; b < BANKS; b = b + 1) begin : g_col
        assign grant_col[b] = bank_grant[b*LANES+l];
      end
      assign lane_ready[l] = |grant_col;
    end
  endgenerate

  assign scrub_gnt = |bank_scrub_gnt;

endmodule

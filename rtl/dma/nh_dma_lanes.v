// nh_dma_lanes: scratchpad lane issuer of the DMA. One registered group of
// up to DMA_LANES word accesses is presented on the DMA client port; each
// lane drops its request when granted, and the next group loads in the cycle
// the last lane of the current one is granted. Sources, round robin: read
// data groups of the R path (from a FIFO, with one word of the tail FIFO
// placed in a lane the group leaves free), halo fill groups, read groups
// of the write-side builder, and the channels' keep-list word reads (one
// word on lane 0), whose responses are marked NH_SPAD_RD_LAT cycles after
// their grant (klr_rsp_valid) so that they reach the keep-list readers and
// not the builder.
// Latency: a FIFO entry reaches the port one cycle after it is at the FIFO
// head and the issue register is free. Groups complete in issue order, so
// read groups return their data in order (fixed scratchpad latency).
// Handshakes: the data and tail FIFOs are pushed without back-pressure (the
// R path reserves room through main_free and tail_free); fill and read
// groups are valid/ready; a write counts as done when its lane is granted.
// abort_req empties the FIFOs and the issue register; reads_busy stays high
// until the last granted read has returned.
`include "nh_defs.vh"
module nh_dma_lanes #(
    parameter integer NCH          = 4,
    parameter integer LANES        = 4,
    parameter integer SPAD_WADDR_W = 16,
    parameter integer MAIN_DEPTH   = 8,
    parameter integer TAIL_DEPTH   = 8
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          abort_req,
    // Read data groups from the R path
    input  wire                          s_main_valid,
    input  wire [                   1:0] s_main_chan,
    input  wire [             LANES-1:0] s_main_lane,
    input  wire [LANES*SPAD_WADDR_W-1:0] s_main_addr,
    input  wire [LANES*`NH_SPAD_WORD_W-1:0] s_main_data,
    input  wire [LANES*`NH_SPAD_WORD_W/8-1:0] s_main_mask,
    input  wire                          s_tail_valid,
    input  wire [                   1:0] s_tail_chan,
    input  wire [      SPAD_WADDR_W-1:0] s_tail_addr,
    input  wire [                  63:0] s_tail_data,
    input  wire [                   7:0] s_tail_mask,
    output wire [$clog2(MAIN_DEPTH+1)-1:0] main_free,
    output wire [$clog2(TAIL_DEPTH+1)-1:0] tail_free,
    // Halo fill groups
    input  wire                          s_fill_valid,
    output wire                          s_fill_ready,
    input  wire [             LANES-1:0] s_fill_lane,
    input  wire [LANES*SPAD_WADDR_W-1:0] s_fill_addr,
    input  wire [LANES*`NH_SPAD_WORD_W/8-1:0] s_fill_mask,
    input  wire [                   7:0] s_fill_byte,
    input  wire [                   1:0] s_fill_chan,
    input  wire                          s_fill_op_last,
    // Read groups of the write-side builder
    input  wire                          s_rdg_valid,
    output wire                          s_rdg_ready,
    input  wire [             LANES-1:0] s_rdg_lane,
    input  wire [LANES*SPAD_WADDR_W-1:0] s_rdg_addr,
    // Keep-list word reads of the channels (one word on lane 0)
    input  wire                          s_klr_valid,
    output wire                          s_klr_ready,
    input  wire [      SPAD_WADDR_W-1:0] s_klr_addr,
    input  wire [                   1:0] s_klr_chan,
    // Keep-list read responses: lane 0 of the response port in this cycle
    output wire                          klr_rsp_valid,
    output wire [                   1:0] klr_rsp_chan,
    // Scratchpad DMA client port (requests)
    output wire [             LANES-1:0] dma_req_valid,
    input  wire [             LANES-1:0] dma_req_ready,
    output wire [             LANES-1:0] dma_req_write,
    output wire [LANES*SPAD_WADDR_W-1:0] dma_req_addr,
    output wire [LANES*`NH_SPAD_WORD_W-1:0] dma_req_wdata,
    output wire [LANES*`NH_SPAD_WORD_W/8-1:0] dma_req_wmask,
    // Completion of fill groups and state
    output wire                          fill_done,
    output wire [                   1:0] fill_done_chan,
    output wire [               NCH-1:0] wr_idle,
    output wire                          reads_busy,
    output wire                          idle
);
  // Scratchpad word (one lane): width in bits and in bytes (mask bits)
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer WORD_B = WORD_W / 8;
  localparam integer WA_W = SPAD_WADDR_W;
  localparam integer MAIN_W = 2 + LANES + LANES * WA_W + LANES * WORD_W + LANES * WORD_B;
  localparam integer TAIL_W = 2 + WA_W + WORD_W + WORD_B;
  localparam integer MCNT_W = $clog2(MAIN_DEPTH + 1);
  localparam integer TCNT_W = $clog2(TAIL_DEPTH + 1);
  localparam integer PEND_W = $clog2(MAIN_DEPTH + TAIL_DEPTH + 3);
  localparam integer RD_LAT = `NH_SPAD_RD_LAT;
  localparam integer SRC_R = 0;
  localparam integer SRC_F = 1;
  localparam integer SRC_D = 2;
  localparam integer SRC_K = 3;
  localparam integer NSRC = 4;
  localparam [MCNT_W-1:0] MAIN_DEPTH_C = MAIN_DEPTH[MCNT_W-1:0];
  localparam [TCNT_W-1:0] TAIL_DEPTH_C = TAIL_DEPTH[TCNT_W-1:0];
  generate
    if (NCH != 4 || LANES < 1 || MAIN_DEPTH < 4 || TAIL_DEPTH < 4) begin : g_check_params
      $fatal(1, "nh_dma_lanes: NCH must be 4, FIFO depths at least 4");
    end
  endgenerate

  // FIFOs of the R path
  wire              main_m_valid;
  wire              main_pop;
  wire [MAIN_W-1:0] main_m_data;
  wire [MCNT_W-1:0] main_count;
  wire              main_s_ready;
  wire              tail_m_valid;
  wire              tail_pop;
  wire [TAIL_W-1:0] tail_m_data;
  wire [TCNT_W-1:0] tail_count;
  wire              tail_s_ready;
  // Head entries
  wire [       1:0] mh_chan;
  wire [ LANES-1:0] mh_lane;
  wire [LANES*WA_W-1:0] mh_addr;
  wire [LANES*WORD_W-1:0] mh_data;
  wire [LANES*WORD_B-1:0] mh_mask;
  wire [       1:0] th_chan;
  wire [  WA_W-1:0] th_addr;
  wire [      63:0] th_data;
  wire [       7:0] th_mask;
  // Completion of R-path write groups, per channel for the pending counts
  wire              main_done;
  wire [       1:0] main_done_chan;
  wire              tail_done;
  wire [       1:0] tail_done_chan;
  // Issue register
  reg  [ LANES-1:0] lane_valid_reg;
  reg  [ LANES-1:0] lane_valid_next;
  reg  [ LANES-1:0] lane_write_reg;
  reg  [ LANES-1:0] lane_write_next;
  reg  [LANES*WA_W-1:0] lane_addr_reg;
  reg  [LANES*WA_W-1:0] lane_addr_next;
  reg  [LANES*WORD_W-1:0] lane_wdata_reg;
  reg  [LANES*WORD_W-1:0] lane_wdata_next;
  reg  [LANES*WORD_B-1:0] lane_wmask_reg;
  reg  [LANES*WORD_B-1:0] lane_wmask_next;
  reg               g_main_reg;
  reg               g_main_next;
  reg  [       1:0] g_main_chan_reg;
  reg  [       1:0] g_main_chan_next;
  reg               g_tail_reg;
  reg               g_tail_next;
  reg  [       1:0] g_tail_chan_reg;
  reg  [       1:0] g_tail_chan_next;
  reg               g_fill_reg;
  reg               g_fill_next;
  reg  [       1:0] g_fill_chan_reg;
  reg  [       1:0] g_fill_chan_next;
  reg               g_kl_reg;
  reg               g_kl_next;
  reg  [       1:0] g_kl_chan_reg;
  reg  [       1:0] g_kl_chan_next;
  // Keep-list reads granted in the last RD_LAT cycles, with their channel
  reg  [RD_LAT-1:0] kl_flight_reg;
  reg  [RD_LAT*2-1:0] kl_fchan_reg;
  // Pending writes per channel and reads in flight
  reg  [PEND_W-1:0] pend_reg     [0:NCH-1];
  reg  [PEND_W-1:0] pend_next    [0:NCH-1];
  reg  [RD_LAT-1:0] rd_flight_reg;
  reg  [RD_LAT-1:0] rd_flight_next;

  wire [ LANES-1:0] lane_left;
  wire              group_free;
  wire              group_done;
  wire              load;
  wire [  NSRC-1:0] src_req;
  wire [  NSRC-1:0] src_grant;
  wire [ LANES-1:0] main_free_lanes;
  wire [ LANES-1:0] tail_slot;
  wire              tail_with_main;
  reg  [ LANES-1:0] tail_slot_sel;
  reg               tail_slot_found;
  integer           i;
  integer           i1;
  integer           c;

  nh_fifo_rf #(
      .W    (MAIN_W),
      .DEPTH(MAIN_DEPTH)
  ) u_main_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_main_valid),
      .s_ready(main_s_ready),
      .s_data ({s_main_chan, s_main_lane, s_main_addr, s_main_data, s_main_mask}),
      .m_valid(main_m_valid),
      .m_ready(main_pop),
      .m_data (main_m_data),
      .count  (main_count)
  );

  nh_fifo_rf #(
      .W    (TAIL_W),
      .DEPTH(TAIL_DEPTH)
  ) u_tail_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(s_tail_valid),
      .s_ready(tail_s_ready),
      .s_data ({s_tail_chan, s_tail_addr, s_tail_data, s_tail_mask}),
      .m_valid(tail_m_valid),
      .m_ready(tail_pop),
      .m_data (tail_m_data),
      .count  (tail_count)
  );

  assign main_free = MAIN_DEPTH_C - main_count;
  assign tail_free = TAIL_DEPTH_C - tail_count;

  assign {mh_chan, mh_lane, mh_addr, mh_data, mh_mask} = main_m_data;
  assign {th_chan, th_addr, th_data, th_mask} = tail_m_data;

  // The issue register takes a new group when every valid lane is granted.
  assign lane_left  = lane_valid_reg & ~dma_req_ready;
  assign group_free = (lane_left == {LANES{1'b0}});
  assign group_done = (lane_valid_reg != {LANES{1'b0}}) && group_free;

  assign src_req[SRC_R] = main_m_valid | tail_m_valid;
  assign src_req[SRC_F] = s_fill_valid;
  assign src_req[SRC_D] = s_rdg_valid;
  assign src_req[SRC_K] = s_klr_valid;
  assign load = group_free & ~abort_req & (src_req != {NSRC{1'b0}});

  nh_arb_rr #(
      .N(NSRC)
  ) u_src_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (src_req),
      .grant  (src_grant),
      .advance(load)
  );

  // A tail word takes the lowest lane the data group leaves free.
  assign main_free_lanes = main_m_valid ? ~mh_lane : {LANES{1'b1}};
  always @* begin
    tail_slot_sel   = {LANES{1'b0}};
    tail_slot_found = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      if (main_free_lanes[i] && !tail_slot_found) begin
        tail_slot_sel[i] = 1'b1;
        tail_slot_found  = 1'b1;
      end
    end
  end
  assign tail_slot      = tail_slot_sel;
  assign tail_with_main = tail_m_valid & tail_slot_found;

  assign main_pop     = abort_req ? main_m_valid : (load & src_grant[SRC_R] & main_m_valid);
  assign tail_pop     = abort_req ? tail_m_valid : (load & src_grant[SRC_R] & tail_with_main);
  assign s_fill_ready = load & src_grant[SRC_F];
  assign s_rdg_ready  = load & src_grant[SRC_D];
  assign s_klr_ready  = load & src_grant[SRC_K];

  always @* begin
    lane_valid_next  = lane_left;
    lane_write_next  = lane_write_reg;
    lane_addr_next   = lane_addr_reg;
    lane_wdata_next  = lane_wdata_reg;
    lane_wmask_next  = lane_wmask_reg;
    g_main_next      = g_main_reg & ~group_done;
    g_main_chan_next = g_main_chan_reg;
    g_tail_next      = g_tail_reg & ~group_done;
    g_tail_chan_next = g_tail_chan_reg;
    g_fill_next      = g_fill_reg & ~group_done;
    g_fill_chan_next = g_fill_chan_reg;
    g_kl_next        = g_kl_reg & ~group_done;
    g_kl_chan_next   = g_kl_chan_reg;
    if (abort_req) begin
      lane_valid_next = {LANES{1'b0}};
      g_main_next     = 1'b0;
      g_tail_next     = 1'b0;
      g_fill_next     = 1'b0;
      g_kl_next       = 1'b0;
    end else if (load) begin
      g_main_next = 1'b0;
      g_tail_next = 1'b0;
      g_fill_next = 1'b0;
      g_kl_next   = 1'b0;
      if (src_grant[SRC_R]) begin
        lane_valid_next  = main_m_valid ? mh_lane : {LANES{1'b0}};
        lane_write_next  = {LANES{1'b1}};
        lane_addr_next   = mh_addr;
        lane_wdata_next  = mh_data;
        lane_wmask_next  = mh_mask;
        g_main_next      = main_m_valid;
        g_main_chan_next = mh_chan;
        g_tail_next      = tail_with_main;
        g_tail_chan_next = th_chan;
        if (tail_with_main) begin
          for (i1 = 0; i1 < LANES; i1 = i1 + 1) begin
            if (tail_slot[i1]) begin
              lane_valid_next[i1]            = 1'b1;
              lane_addr_next[i1*WA_W+:WA_W]  = th_addr;
              lane_wdata_next[i1*WORD_W+:WORD_W]     = th_data;
              lane_wmask_next[i1*WORD_B+:WORD_B]       = th_mask;
            end
          end
        end
      end else if (src_grant[SRC_F]) begin
        lane_valid_next  = s_fill_lane;
        lane_write_next  = {LANES{1'b1}};
        lane_addr_next   = s_fill_addr;
        lane_wdata_next  = {(LANES * WORD_B) {s_fill_byte}};
        lane_wmask_next  = s_fill_mask;
        g_fill_next      = s_fill_op_last;
        g_fill_chan_next = s_fill_chan;
      end else if (src_grant[SRC_D]) begin
        lane_valid_next = s_rdg_lane;
        lane_write_next = {LANES{1'b0}};
        lane_addr_next  = s_rdg_addr;
        lane_wmask_next = {(LANES * WORD_B) {1'b0}};
      end else begin
        lane_valid_next       = {{(LANES - 1) {1'b0}}, 1'b1};
        lane_write_next       = {LANES{1'b0}};
        lane_addr_next[WA_W-1:0] = s_klr_addr;
        lane_wmask_next       = {(LANES * WORD_B) {1'b0}};
        g_kl_next             = 1'b1;
        g_kl_chan_next        = s_klr_chan;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lane_valid_reg <= {LANES{1'b0}};
      g_main_reg     <= 1'b0;
      g_tail_reg     <= 1'b0;
      g_fill_reg     <= 1'b0;
      g_kl_reg       <= 1'b0;
    end else begin
      lane_valid_reg <= lane_valid_next;
      g_main_reg     <= g_main_next;
      g_tail_reg     <= g_tail_next;
      g_fill_reg     <= g_fill_next;
      g_kl_reg       <= g_kl_next;
    end
  end

  always @(posedge clk) begin
    lane_write_reg  <= lane_write_next;
    lane_addr_reg   <= lane_addr_next;
    lane_wdata_reg  <= lane_wdata_next;
    lane_wmask_reg  <= lane_wmask_next;
    g_main_chan_reg <= g_main_chan_next;
    g_tail_chan_reg <= g_tail_chan_next;
    g_fill_chan_reg <= g_fill_chan_next;
    g_kl_chan_reg   <= g_kl_chan_next;
  end

  assign main_done      = group_done & g_main_reg;
  assign main_done_chan = g_main_chan_reg;
  assign tail_done      = group_done & g_tail_reg;
  assign tail_done_chan = g_tail_chan_reg;
  assign fill_done      = group_done & g_fill_reg;
  assign fill_done_chan = g_fill_chan_reg;

  // Pending R-path writes per channel: FIFO entries and the issue register.
  always @* begin
    for (c = 0; c < NCH; c = c + 1) begin
      pend_next[c] = pend_reg[c];
      if (abort_req) begin
        pend_next[c] = {PEND_W{1'b0}};
      end else begin
        pend_next[c] = pend_reg[c] +
            {{(PEND_W - 1) {1'b0}}, s_main_valid && (s_main_chan == c[1:0])} +
            {{(PEND_W - 1) {1'b0}}, s_tail_valid && (s_tail_chan == c[1:0])} -
            {{(PEND_W - 1) {1'b0}}, main_done && (main_done_chan == c[1:0])} -
            {{(PEND_W - 1) {1'b0}}, tail_done && (tail_done_chan == c[1:0])};
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < NCH; gc = gc + 1) begin : g_pend
      always @(posedge clk) begin
        if (rst) begin
          pend_reg[gc] <= {PEND_W{1'b0}};
        end else begin
          pend_reg[gc] <= pend_next[gc];
        end
      end
      assign wr_idle[gc] = (pend_reg[gc] == {PEND_W{1'b0}});
    end
  endgenerate

  // Reads granted in the last RD_LAT cycles have data still to return.
  always @* begin
    rd_flight_next = {
      rd_flight_reg[RD_LAT-2:0],
      ((lane_valid_reg & ~lane_write_reg & dma_req_ready) != {LANES{1'b0}})
    };
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_flight_reg <= {RD_LAT{1'b0}};
    end else begin
      rd_flight_reg <= rd_flight_next;
    end
  end

  // A keep-list group is lane 0 alone: its grant completes the group. The
  // response is on lane 0 RD_LAT cycles after the grant, in issue order
  // with the builder's reads.
  always @(posedge clk) begin
    if (rst) begin
      kl_flight_reg <= {RD_LAT{1'b0}};
    end else begin
      kl_flight_reg <= {kl_flight_reg[RD_LAT-2:0], group_done & g_kl_reg};
    end
  end

  always @(posedge clk) begin
    kl_fchan_reg <= {kl_fchan_reg[RD_LAT*2-3:0], g_kl_chan_reg};
  end

  assign klr_rsp_valid = kl_flight_reg[RD_LAT-1];
  assign klr_rsp_chan  = kl_fchan_reg[RD_LAT*2-1-:2];

  assign reads_busy = (rd_flight_reg != {RD_LAT{1'b0}}) ||
      ((lane_valid_reg & ~lane_write_reg) != {LANES{1'b0}});

  assign idle = !main_m_valid && !tail_m_valid && (lane_valid_reg == {LANES{1'b0}});

  assign dma_req_valid = lane_valid_reg;
  assign dma_req_write = lane_write_reg;
  assign dma_req_addr  = lane_addr_reg;
  assign dma_req_wdata = lane_wdata_reg;
  assign dma_req_wmask = lane_wmask_reg;

  // The push sides are reserved by the R path; the ready outputs are
  // observed by the bound checker only.
  wire unused_ready;
  assign unused_ready = main_s_ready ^ tail_s_ready;
endmodule

// nh_spad_evt: ECC event queues and the scratchpad's fault event port.
// Each bank pushes at most one event per cycle (its stage 4) into its own
// EVQ_DEPTH-entry queue; nh_arb_rr drains one queue head per cycle, round
// robin over the banks, into the registered fault event outputs and the
// ecc_sbe / ecc_dbe pulses. No event is lost: a bank with a queued event or
// an event in stage 4 gets no RAM-read grant (read_busy), so at most its
// three younger accesses in S1..S3 can still add an event, and EVQ_DEPTH = 4
// holds them. flt_info = {client, zero, word address}; the word address is
// rebuilt from the bank and row ({row, bank ^ row[B-1:0]}).
// Latency: an event pushed in cycle t is on flt_* at t+2 at the earliest.
// Handshakes: queue push never refused (checked by assertion); flt_valid and
// the ecc pulses are one-cycle pulses.
`include "nh_defs.vh"

module nh_spad_evt #(
    parameter integer BANKS   = 16,
    parameter integer WADDR_W = 16
) (
    // Clock and reset
    input  wire                                     clk,
    input  wire                                     rst,
    // Bank events, stage 4
    input  wire [                        BANKS-1:0] bank_ev_valid,
    input  wire [                        BANKS-1:0] bank_ev_dbe,
    input  wire [                      BANKS*3-1:0] bank_ev_client,
    input  wire [BANKS*(WADDR_W-$clog2(BANKS))-1:0] bank_ev_row,
    // Queue state to the arbiter
    output wire [                        BANKS-1:0] evq_busy,
    // Fault event port and counter pulses (registered)
    output wire                                     flt_valid,
    output wire [                  `NH_FLT_W-1:0] flt_src,
    output wire [              `NH_FLT_INFO_W-1:0] flt_info,
    output wire                                     ecc_sbe,
    output wire                                     ecc_dbe
);

  localparam integer BANK_W = $clog2(BANKS);
  localparam integer ROW_W = WADDR_W - BANK_W;
  localparam integer CLIENT_W = 3;
  localparam integer INFO_W = `NH_FLT_INFO_W;
  // Queue entry: {dbe, client, word address}.
  localparam integer EV_W = 1 + CLIENT_W + WADDR_W;
  localparam integer EVQ_DEPTH = 4;
  localparam integer EVQ_CNT_W = $clog2(EVQ_DEPTH + 1);

  generate
    if (BANKS < 2 || (1 << BANK_W) != BANKS || WADDR_W < 2 * BANK_W ||
        WADDR_W + CLIENT_W > INFO_W) begin : g_check_params
      $fatal(1, "nh_spad_evt: BANKS a power of two >= 2, 2*log2(BANKS) <= WADDR_W <= 37");
    end
  endgenerate

  wire [ BANKS*EV_W-1:0] head;
  wire [      BANKS-1:0] head_valid;
  wire [      BANKS-1:0] drain;
  // Push-side ready: by the read_busy rule a push always finds room; the
  // bound checker asserts it, the logic does not need it.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      BANKS-1:0] evq_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BANKS*EVQ_CNT_W-1:0] unused_count;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK_ID = b;
      wire [ROW_W-1:0]   row;
      wire [WADDR_W-1:0] word_addr;

      assign row       = bank_ev_row[b*ROW_W+:ROW_W];
      assign word_addr = {row, BANK_ID ^ row[BANK_W-1:0]};

      nh_fifo_flop #(
          .W    (EV_W),
          .DEPTH(EVQ_DEPTH)
      ) u_evq (
          .clk    (clk),
          .rst    (rst),
          .s_valid(bank_ev_valid[b]),
          .s_ready(evq_push_ready[b]),
          .s_data ({bank_ev_dbe[b], bank_ev_client[b*CLIENT_W+:CLIENT_W], word_addr}),
          .m_valid(head_valid[b]),
          .m_ready(drain[b]),
          .m_data (head[b*EV_W+:EV_W]),
          .count  (unused_count[b*EVQ_CNT_W+:EVQ_CNT_W])
      );
    end
  endgenerate

  assign evq_busy = head_valid;

  nh_arb_rr #(
      .N(BANKS)
  ) u_drain_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (head_valid),
      .grant  (drain),
      .advance(|drain)
  );

  // Drained entry: AND-OR over the one-hot drain grant.
  reg     [EV_W-1:0] drained;
  integer            i;

  always @* begin
    drained = {EV_W{1'b0}};
    for (i = 0; i < BANKS; i = i + 1) begin
      drained = drained | ({EV_W{drain[i]}} & head[i*EV_W+:EV_W]);
    end
  end

  reg                 flt_valid_reg;
  reg                 flt_valid_next;
  reg                 ecc_sbe_reg;
  reg                 ecc_sbe_next;
  reg                 ecc_dbe_reg;
  reg                 ecc_dbe_next;
  reg [`NH_FLT_W-1:0] flt_src_reg;
  reg [`NH_FLT_W-1:0] flt_src_next;
  reg [   INFO_W-1:0] flt_info_reg;
  reg [   INFO_W-1:0] flt_info_next;
  wire                drained_dbe;

  assign drained_dbe = drained[EV_W-1];

  always @* begin
    flt_valid_next = |drain;
    ecc_sbe_next   = (|drain) && !drained_dbe;
    ecc_dbe_next   = (|drain) && drained_dbe;
  end

  always @* begin
    flt_src_next  = drained_dbe ? `NH_FLT_SPAD_DBE : `NH_FLT_SPAD_SBE;
    flt_info_next = {drained[EV_W-2-:CLIENT_W], {(INFO_W - CLIENT_W - WADDR_W) {1'b0}},
                     drained[WADDR_W-1:0]};
  end

  always @(posedge clk) begin
    if (rst) begin
      flt_valid_reg <= 1'b0;
      ecc_sbe_reg   <= 1'b0;
      ecc_dbe_reg   <= 1'b0;
    end else begin
      flt_valid_reg <= flt_valid_next;
      ecc_sbe_reg   <= ecc_sbe_next;
      ecc_dbe_reg   <= ecc_dbe_next;
    end
  end

  always @(posedge clk) begin
    if (flt_valid_next) begin
      flt_src_reg  <= flt_src_next;
      flt_info_reg <= flt_info_next;
    end
  end

  assign flt_valid = flt_valid_reg;
  assign flt_src   = flt_src_reg;
  assign flt_info  = flt_info_reg;
  assign ecc_sbe   = ecc_sbe_reg;
  assign ecc_dbe   = ecc_dbe_reg;

endmodule

// nh_perf_cnt: performance counters of the register file. 32-bit wrapping
// counters of busy cycles per engine (NH_ENG_*), AXI R beats, AXI W beats,
// AR stall cycles and core cycles since reset or the last clear.
// Latency: the event inputs are registered first, so a counter shows an
// event two cycles after its pulse. clear zeroes every counter at the next
// edge and drops the events pulsed in the cycle before it (held in the
// input register).
// Handshakes: none (levels and pulses, accepted every cycle).
`include "nh_defs.vh"

module nh_perf_cnt #(
    parameter integer ENG_NUM = `NH_ENG_NUM
) (
    // Clock and reset
    input  wire                  clk,
    input  wire                  rst,
    // Clear all counters (pulse)
    input  wire                  clear,
    // Events: busy levels per engine, pulses from the DMA
    input  wire [   ENG_NUM-1:0] eng_busy,
    input  wire                  axi_rd_beat,
    input  wire                  axi_wr_beat,
    input  wire                  axi_ar_stall,
    // Counter values, engine e at [e*32 +: 32]
    output wire [ENG_NUM*32-1:0] busy_cnt,
    output wire [          31:0] axi_rd_cnt,
    output wire [          31:0] axi_wr_cnt,
    output wire [          31:0] ar_stall_cnt,
    output wire [          31:0] cycle_cnt
);

  // Counters in one vector: engines first, then the four global counters.
  localparam integer IDX_RD = ENG_NUM;
  localparam integer IDX_WR = ENG_NUM + 1;
  localparam integer IDX_STALL = ENG_NUM + 2;
  localparam integer IDX_CYCLE = ENG_NUM + 3;
  localparam integer NUM_CNT = ENG_NUM + 4;

  generate
    if (ENG_NUM < 1) begin : g_check_params
      $fatal(1, "nh_perf_cnt: ENG_NUM must be at least 1");
    end
  endgenerate

  reg     [NUM_CNT-1:0] event_reg;
  reg     [       31:0] cnt_reg  [0:NUM_CNT-1];
  reg     [       31:0] cnt_next [0:NUM_CNT-1];
  integer               c;

  always @(posedge clk) begin
    if (rst) begin
      event_reg <= {NUM_CNT{1'b0}};
    end else begin
      event_reg <= {1'b1, axi_ar_stall, axi_wr_beat, axi_rd_beat, eng_busy};
    end
  end

  always @* begin
    for (c = 0; c < NUM_CNT; c = c + 1) begin
      if (clear) begin
        cnt_next[c] = 32'd0;
      end else if (event_reg[c]) begin
        cnt_next[c] = cnt_reg[c] + 32'd1;
      end else begin
        cnt_next[c] = cnt_reg[c];
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < NUM_CNT; c = c + 1) begin
      if (rst) begin
        cnt_reg[c] <= 32'd0;
      end else begin
        cnt_reg[c] <= cnt_next[c];
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < ENG_NUM; e = e + 1) begin : g_busy
      assign busy_cnt[e*32+:32] = cnt_reg[e];
    end
  endgenerate

  assign axi_rd_cnt   = cnt_reg[IDX_RD];
  assign axi_wr_cnt   = cnt_reg[IDX_WR];
  assign ar_stall_cnt = cnt_reg[IDX_STALL];
  assign cycle_cnt    = cnt_reg[IDX_CYCLE];

endmodule

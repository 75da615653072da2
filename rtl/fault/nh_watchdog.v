// nh_watchdog: per-engine progress watchdogs of the fault manager. Engine
// e's counter counts consecutive cycles with busy[e] high and progress[e]
// low, and clears on progress or when the engine is idle. It stops at
// limit; reaching limit (limit nonzero) is an expiry, reported once each
// time the counter reaches the limit. Expiries queue in a pending
// vector and leave as NH_FLT_WATCHDOG events, lowest engine first, one per
// cycle, with info = engine index and job = the running job.
// Latency: counter equal to limit in cycle t, compare registered in t+1,
// event register valid in cycle t+2 (later only behind other engines'
// expiries of the same cycle).
// Handshakes: ev_valid is a pulse (the fault manager accepts every cycle).
`include "nh_defs.vh"

module nh_watchdog #(
    parameter integer ENG_NUM = `NH_ENG_NUM
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Engine activity (levels and pulses from the engines)
    input  wire [       ENG_NUM-1:0] busy,
    input  wire [       ENG_NUM-1:0] progress,
    // Limit in core cycles, 0 disables; job id of the running job
    input  wire [              31:0] limit,
    input  wire [               7:0] job,
    // Fault event out
    output wire                      ev_valid,
    output wire [    `NH_FLT_W-1:0]  ev_src,
    output wire [               7:0] ev_job,
    output wire [`NH_FLT_INFO_W-1:0] ev_info
);

  localparam integer ENG_IDX_W = (ENG_NUM > 1) ? $clog2(ENG_NUM) : 1;

  generate
    if (ENG_NUM < 1 || ENG_IDX_W > `NH_FLT_INFO_W) begin : g_check_params
      $fatal(1, "nh_watchdog: ENG_NUM must be at least 1 and its index fit the fault info");
    end
  endgenerate

  reg     [         31:0] stall_cnt_reg [0:ENG_NUM-1];
  reg     [         31:0] stall_cnt_next[0:ENG_NUM-1];
  reg     [  ENG_NUM-1:0] at_limit;
  reg     [  ENG_NUM-1:0] hit_reg;
  reg     [  ENG_NUM-1:0] hit_prev_reg;
  reg     [  ENG_NUM-1:0] pend_reg;
  reg     [  ENG_NUM-1:0] pend_next;
  wire    [  ENG_NUM-1:0] expire;
  wire    [  ENG_NUM-1:0] cand;
  wire    [  ENG_NUM-1:0] pick;
  reg     [ENG_IDX_W-1:0] pick_idx;
  reg                     ev_valid_reg;
  reg     [          7:0] ev_job_reg;
  reg     [ENG_IDX_W-1:0] ev_eng_reg;
  wire                    limit_on;
  integer                 e;

  assign limit_on = (limit != 32'd0);

  // Counter: clears on progress or idle, counts stalled cycles, stops at the
  // limit. A lowered limit below the count also reads as reached.
  always @* begin
    for (e = 0; e < ENG_NUM; e = e + 1) begin
      at_limit[e] = (stall_cnt_reg[e] >= limit);
      if (!busy[e] || progress[e]) begin
        stall_cnt_next[e] = 32'd0;
      end else if (at_limit[e]) begin
        stall_cnt_next[e] = stall_cnt_reg[e];
      end else begin
        stall_cnt_next[e] = stall_cnt_reg[e] + 32'd1;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENG_NUM; e = e + 1) begin
      if (rst) begin
        stall_cnt_reg[e] <= 32'd0;
      end else begin
        stall_cnt_reg[e] <= stall_cnt_next[e];
      end
    end
  end

  // The compare is registered to keep the 32-bit compare and the pending
  // queue in different cycles. An expiry is the rising edge of hit.
  always @(posedge clk) begin
    if (rst) begin
      hit_reg      <= {ENG_NUM{1'b0}};
      hit_prev_reg <= {ENG_NUM{1'b0}};
    end else begin
      hit_reg      <= at_limit & {ENG_NUM{limit_on}};
      hit_prev_reg <= hit_reg;
    end
  end

  assign expire = hit_reg & ~hit_prev_reg;

  // Pending expiries: lowest index leaves first, others wait.
  assign cand = pend_reg | expire;
  assign pick = cand & (~cand + 1'b1);

  always @* begin
    pend_next = cand & ~pick;
  end

  always @* begin
    pick_idx = {ENG_IDX_W{1'b0}};
    for (e = 0; e < ENG_NUM; e = e + 1) begin
      if (pick[e]) begin
        pick_idx = pick_idx | e[ENG_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_reg     <= {ENG_NUM{1'b0}};
      ev_valid_reg <= 1'b0;
    end else begin
      pend_reg     <= pend_next;
      ev_valid_reg <= (cand != {ENG_NUM{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (cand != {ENG_NUM{1'b0}}) begin
      ev_eng_reg <= pick_idx;
      ev_job_reg <= job;
    end
  end

  assign ev_valid = ev_valid_reg;
  assign ev_src   = `NH_FLT_WATCHDOG;
  assign ev_job   = ev_job_reg;
  assign ev_info  = {{(`NH_FLT_INFO_W - ENG_IDX_W) {1'b0}}, ev_eng_reg};

endmodule

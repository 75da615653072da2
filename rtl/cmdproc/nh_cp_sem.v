// nh_cp_sem: the 16 counting semaphores of a job (8 bits each).
// A pick that waits on a semaphore decrements it (the scheduler picks only
// when nz is high); each completing command that signals one increments
// it, up to PORTS increments per cycle. The decrement is registered and
// applied one cycle after the pick, so the pick path ends at this input;
// nz already counts the registered decrement (count above one, or count one
// with no decrement pending), so a second waiter never takes the same unit.
// A count that would pass 255 saturates and raises ovf_valid with the mask
// of such semaphores (a descriptor error). clear (JOB_BEGIN issue, abort
// flush) sets all to zero, drops a pending decrement and takes priority.
// Latency: a pick or increment is visible in nz in the next cycle.
`include "nh_defs.vh"

module nh_cp_sem #(
    parameter integer PORTS = 9
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // Updates
    input  wire               clear,
    input  wire               dec_valid,
    input  wire [        3:0] dec_sem,
    input  wire [  PORTS-1:0] inc_valid,
    input  wire [4*PORTS-1:0] inc_sem,
    // Status
    output wire [       15:0] nz,
    output wire               ovf_valid,
    output wire [       15:0] ovf_mask
);

  localparam integer NSEM = 16;
  localparam integer CNT_W = 8;
  localparam [CNT_W+1:0] CNT_MAX = 10'd255;

  generate
    if (PORTS < 1 || PORTS > 15) begin : g_bad_ports
      $fatal(1, "nh_cp_sem: PORTS must be 1..15");
    end
  endgenerate

  reg [CNT_W-1:0] cnt_reg[0:NSEM-1];
  reg [CNT_W-1:0] cnt_next[0:NSEM-1];
  reg [NSEM-1:0] ovf_mask_reg;
  reg [NSEM-1:0] ovf_mask_next;
  reg dec_pend_reg;
  reg [3:0] dec_sem_reg;

  always @(posedge clk) begin
    if (rst) begin
      dec_pend_reg <= 1'b0;
    end else begin
      dec_pend_reg <= dec_valid & ~clear;
    end
  end

  always @(posedge clk) begin
    if (dec_valid) begin
      dec_sem_reg <= dec_sem;
    end
  end

  // Increments per semaphore this cycle
  reg [3:0] inc_cnt[0:NSEM-1];
  integer s;
  integer p;
  always @* begin
    for (s = 0; s < NSEM; s = s + 1) begin
      inc_cnt[s] = 4'd0;
      for (p = 0; p < PORTS; p = p + 1) begin
        if (inc_valid[p] && inc_sem[4*p+:4] == s[3:0]) begin
          inc_cnt[s] = inc_cnt[s] + 4'd1;
        end
      end
    end
  end

  reg [CNT_W+1:0] sum;
  integer t;
  always @* begin
    for (t = 0; t < NSEM; t = t + 1) begin
      sum = {2'b00, cnt_reg[t]} + {6'd0, inc_cnt[t]} -
          {9'd0, dec_pend_reg && dec_sem_reg == t[3:0]};
      ovf_mask_next[t] = ~clear & (sum > CNT_MAX);
      if (clear) begin
        cnt_next[t] = {CNT_W{1'b0}};
      end else if (sum > CNT_MAX) begin
        cnt_next[t] = CNT_MAX[CNT_W-1:0];
      end else begin
        cnt_next[t] = sum[CNT_W-1:0];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NSEM; g = g + 1) begin : g_cnt
      always @(posedge clk) begin
        if (rst) begin
          cnt_reg[g] <= {CNT_W{1'b0}};
        end else begin
          cnt_reg[g] <= cnt_next[g];
        end
      end
      wire dec_here = dec_pend_reg & (dec_sem_reg == g);
      assign nz[g] = (|cnt_reg[g][CNT_W-1:1]) | (cnt_reg[g][0] & ~dec_here);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      ovf_mask_reg <= {NSEM{1'b0}};
    end else begin
      ovf_mask_reg <= ovf_mask_next;
    end
  end

  assign ovf_valid = |ovf_mask_reg;
  assign ovf_mask = ovf_mask_reg;

endmodule

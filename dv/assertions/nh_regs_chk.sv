// nh_regs_chk: concurrent assertions on the watchdogs and the fault
// interrupt path of nh_regs (bound to every nh_regs instance).
// Checked: a watchdog counter is nonzero only after a cycle in which its
// engine was busy without progress (CTRL: without progress of any engine),
// so it never counts an idle or progressing engine; a watchdog event names
// an existing engine; and an expiry raises irq_fault exactly five core
// cycles after the counter reached the limit (four after the registered
// compare rose) when FLT_MASK bit 11 and IRQ_MASK bit 1 allow it, within
// the specification's limit of 16.
`include "nh_defs.vh"

module nh_regs_chk #(
    parameter integer ENG_NUM  = `NH_ENG_NUM,
    parameter integer CTRL_ENG = {28'd0, `NH_ENG_CTRL}
) (
    input wire                      clk,
    input wire                      rst,
    // Engine activity at the nh_regs ports
    input wire [       ENG_NUM-1:0] eng_busy,
    input wire [       ENG_NUM-1:0] eng_progress,
    // Watchdog internals
    input wire [              31:0] stall_cnt    [0:ENG_NUM-1],
    input wire [       ENG_NUM-1:0] expire,
    input wire                      wd_valid,
    input wire [`NH_FLT_INFO_W-1:0] wd_info,
    // Interrupt enables on the path
    input wire [     `NH_FLT_NUM-1:0] flt_mask,
    input wire [                 1:0] irq_mask,
    input wire                      irq_fault
);

  localparam integer IRQ_FAULT = 1;
  localparam integer WD_IRQ_LAT = 4;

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

  // Cycles since reset, saturating, so $past never reaches into reset.
  int unsigned since_rst;
  always @(posedge clk) begin
    if (rst) begin
      since_rst <= 0;
    end else if (since_rst < WD_IRQ_LAT) begin
      since_rst <= since_rst + 1;
    end
  end

  // Engine e is stalled: busy without progress (CTRL: without progress of
  // any engine).
  logic [ENG_NUM-1:0] stalled;
  logic [ENG_NUM-1:0] stalled_prev;

  always_comb begin
    stalled = eng_busy & ~eng_progress;
    stalled[CTRL_ENG] = eng_busy[CTRL_ENG] && (eng_progress == '0);
  end

  always @(posedge clk) begin
    stalled_prev <= stalled;
  end

  genvar e;
  generate
    for (e = 0; e < ENG_NUM; e = e + 1) begin : g_eng
      a_count_only_stalled :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
          since_rst >= 1 && stall_cnt[e] != 32'd0 |-> stalled_prev[e]);
    end
  endgenerate

  a_wd_engine :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) wd_valid |-> wd_info < ENG_NUM);

  a_wd_irq_latency :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) since_rst >= WD_IRQ_LAT && $past(
      expire != '0, WD_IRQ_LAT
  ) && $past(
      flt_mask[`NH_FLT_WATCHDOG], WD_IRQ_LAT - 1
  ) && irq_mask[IRQ_FAULT] |-> irq_fault);

  c_wd_expiry :
  cover property (@(posedge clk) disable iff (rst || !reset_seen) expire != '0);

  c_ctrl_held_by_other :
  cover property (@(posedge clk) disable iff (rst || !reset_seen)
      eng_busy[CTRL_ENG] && !eng_progress[CTRL_ENG] && eng_progress != '0);

endmodule

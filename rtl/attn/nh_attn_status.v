// nh_attn_status: error state and end of a command of the attention
// sequencer's schedulers, shared by the decode and the MANY scheduler (one
// of them runs at a time). Records the first nonzero completion status of
// the running command (err, which stops the scheduler's picks) and, for a
// failed low-plane fetch, the refetch fault (K_LO + h*D/2 of the fetch's
// head). Latency: err and the refetch fault one cycle after the failing
// completion; done and done_status one cycle after the scheduler's finish;
// progress one cycle after a pick or a completion. Handshakes: none (start
// and finish are single-cycle pulses of the running scheduler). Abort:
// every state clears.
`include "nh_defs.vh"

module nh_attn_status (
    // Clock, reset, abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      abort_req,
    // Running scheduler: command start, running, finish, pick
    input  wire                      start,
    input  wire                      run,
    input  wire                      finish,
    input  wire                      pick,
    // Completion summary of the cycle (nh_attn_cpl)
    input  wire                      any_pop,
    input  wire                      any_err,
    input  wire [      `NH_ST_W-1:0] first_st,
    input  wire                      kl_axi_err,
    input  wire [               3:0] err_head,
    // Command fields: low-plane address, log2 of D
    input  wire [`NH_AXI_ADDR_W-1:0] klo_addr,
    input  wire [               2:0] dim_log,
    // Error state and result
    output wire                      err,
    output reg                       done,
    output reg  [      `NH_ST_W-1:0] done_status,
    output reg                       refetch_err,
    output reg  [`NH_AXI_ADDR_W-1:0] refetch_info,
    output reg                       progress
);

  reg err_reg;
  reg [`NH_ST_W-1:0] err_st_reg;
  // The first failure of the running command; failures after it (and any
  // while no command runs) are not recorded.
  wire first_err = any_err & ~err_reg & run;
  wire [`NH_AXI_ADDR_W-1:0] refetch_addr = klo_addr +
      ({{(`NH_AXI_ADDR_W - 4) {1'b0}}, err_head} << (dim_log - 3'd1));

  assign err = err_reg;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      err_reg <= 1'b0;
      err_st_reg <= `NH_ST_OK;
    end else if (first_err) begin
      err_reg <= 1'b1;
      err_st_reg <= first_st;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      done <= 1'b0;
      done_status <= `NH_ST_OK;
      refetch_err <= 1'b0;
      progress <= 1'b0;
    end else begin
      done <= finish;
      done_status <= err_reg ? err_st_reg : `NH_ST_OK;
      refetch_err <= first_err & kl_axi_err;
      progress <= pick | any_pop;
    end
  end

  always @(posedge clk) begin
    if (first_err) begin
      refetch_info <= refetch_addr;
    end
  end

endmodule

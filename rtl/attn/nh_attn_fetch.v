// nh_attn_fetch: the K and V fetch streams' chunk counters and memory
// addresses, shared by the decode and the MANY scheduler (one of them runs
// at a time; both fetch chunk c of K and of V in order, c = 0, 1, ...). For
// the next chunk of each stream it gives the chunks issued and the memory
// address of its sub-command: K (V) itself with a keep list (the window
// gather walks the list), else a running address that adds
// TSTRIDE << log2(RC) per chunk (no multiply). Latency: counters and
// addresses registered, one chunk further the cycle after a take.
// Handshakes: take_k and take_v are the running scheduler's picks of a K or
// V chunk. Command start and abort: the counters return to chunk 0; the
// addresses load at the start.
`include "nh_defs.vh"

module nh_attn_fetch #(
    // log2 of the fetch chunk RC
    parameter integer RCL = 5
) (
    // Clock, reset, abort, command start
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      abort_req,
    input  wire                      start,
    // Command fields (stable while running)
    input  wire                      kl_tok,
    input  wire [              15:0] k_tstride,
    input  wire [              15:0] v_tstride,
    input  wire [`NH_AXI_ADDR_W-1:0] k_addr,
    input  wire [`NH_AXI_ADDR_W-1:0] v_addr,
    // Chunks taken by the running scheduler
    input  wire                      take_k,
    input  wire                      take_v,
    // Next chunk of each stream: chunks issued, memory address
    output wire [              15:0] k_i,
    output wire [              15:0] v_i,
    output wire [`NH_AXI_ADDR_W-1:0] k_mem,
    output wire [`NH_AXI_ADDR_W-1:0] v_mem
);

  generate
    if (RCL < 3 || RCL > 8) begin : g_check_params
      $fatal(1, "nh_attn_fetch: fetch chunks of 8..256 tokens");
    end
  endgenerate

  reg [15:0] k_i_reg;
  reg [15:0] v_i_reg;
  reg [`NH_AXI_ADDR_W-1:0] k_mem_reg;
  reg [`NH_AXI_ADDR_W-1:0] v_mem_reg;
  wire [`NH_AXI_ADDR_W-1:0] k_step = {{(`NH_AXI_ADDR_W - 16) {1'b0}}, k_tstride} << RCL;
  wire [`NH_AXI_ADDR_W-1:0] v_step = {{(`NH_AXI_ADDR_W - 16) {1'b0}}, v_tstride} << RCL;

  always @(posedge clk) begin
    if (rst || abort_req || start) begin
      k_i_reg <= 16'd0;
      v_i_reg <= 16'd0;
    end else begin
      if (take_k) k_i_reg <= k_i_reg + 16'd1;
      if (take_v) v_i_reg <= v_i_reg + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      k_mem_reg <= k_addr;
      v_mem_reg <= v_addr;
    end else begin
      if (take_k) k_mem_reg <= k_mem_reg + k_step;
      if (take_v) v_mem_reg <= v_mem_reg + v_step;
    end
  end

  assign k_i = k_i_reg;
  assign v_i = v_i_reg;
  assign k_mem = kl_tok ? k_addr : k_mem_reg;
  assign v_mem = kl_tok ? v_addr : v_mem_reg;

endmodule

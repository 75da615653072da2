// nh_attn_spmux: the attention sequencer's scratchpad lane shares the
// SELECT engine's client port (one lane). A pending sequencer request is
// presented instead of the selector's (the selector's ready is low in that
// cycle; both drive their requests from flops, so the port still sees
// flop-driven requests behind one multiplexer). A shift register of
// NH_SPAD_RD_LAT owner bits, one per cycle since a read was granted, returns
// each response to its requester. Latency: none on requests; responses as
// the scratchpad's. Handshakes: the scratchpad client port rules on both
// sides.
`include "nh_defs.vh"

module nh_attn_spmux #(
    parameter integer WADDR_W = 11
) (
    // Clock and reset
    input  wire               clk,
    input  wire               rst,
    // Sequencer lane
    input  wire               att_req_valid,
    output wire               att_req_ready,
    input  wire               att_req_write,
    input  wire [WADDR_W-1:0] att_req_addr,
    input  wire [       63:0] att_req_wdata,
    input  wire [        7:0] att_req_wmask,
    output wire               att_rsp_valid,
    // Selector lane
    input  wire               sel_req_valid,
    output wire               sel_req_ready,
    input  wire               sel_req_write,
    input  wire [WADDR_W-1:0] sel_req_addr,
    input  wire [       63:0] sel_req_wdata,
    input  wire [        7:0] sel_req_wmask,
    output wire               sel_rsp_valid,
    // Scratchpad client port (shared)
    output wire               m_req_valid,
    input  wire               m_req_ready,
    output wire               m_req_write,
    output wire [WADDR_W-1:0] m_req_addr,
    output wire [       63:0] m_req_wdata,
    output wire [        7:0] m_req_wmask,
    input  wire               m_rsp_valid
);

  localparam integer LAT = `NH_SPAD_RD_LAT;

  generate
    if (WADDR_W < 1 || LAT < 2) begin : g_check_params
      $fatal(1, "nh_attn_spmux: WADDR_W >= 1 and NH_SPAD_RD_LAT >= 2");
    end
  endgenerate

  assign m_req_valid = att_req_valid | sel_req_valid;
  assign m_req_write = att_req_valid ? att_req_write : sel_req_write;
  assign m_req_addr = att_req_valid ? att_req_addr : sel_req_addr;
  assign m_req_wdata = att_req_valid ? att_req_wdata : sel_req_wdata;
  assign m_req_wmask = att_req_valid ? att_req_wmask : sel_req_wmask;
  assign att_req_ready = m_req_ready & att_req_valid;
  assign sel_req_ready = m_req_ready & ~att_req_valid;

  // Owner of each granted read, LAT cycles deep: bit LAT-1 names the owner
  // of the response that arrives in this cycle.
  reg [LAT-1:0] own_reg;
  reg [LAT-1:0] own_next;
  wire att_rd_grant = att_req_valid & m_req_ready & ~att_req_write;

  always @* begin
    own_next = {own_reg[LAT-2:0], att_rd_grant};
  end

  always @(posedge clk) begin
    if (rst) begin
      own_reg <= {LAT{1'b0}};
    end else begin
      own_reg <= own_next;
    end
  end

  assign att_rsp_valid = m_rsp_valid & own_reg[LAT-1];
  assign sel_rsp_valid = m_rsp_valid & ~own_reg[LAT-1];

endmodule

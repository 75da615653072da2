// nh_spad_rsp: response crossbar of the scratchpad. Each bank presents at
// most one read result per cycle in its stage 4 (rsp_valid, the lane it
// belongs to, data, poison). A lane is granted at most one bank per cycle
// and every bank has the same pipeline depth, so at most one bank's stage 4
// holds a given lane. Per lane, an AND-OR multiplexer over the banks feeds
// the lane's response register.
// Latency: one cycle (bank stage 4 at grant + 4 to the lane output at
// grant + 5 = NH_SPAD_RD_LAT). Handshakes: none; responses have no
// back-pressure.
`include "nh_defs.vh"

module nh_spad_rsp #(
    parameter integer BANKS = 16,
    parameter integer LANES = 15
) (
    // Clock and reset
    input  wire                               clk,
    input  wire                               rst,
    // Bank stage-4 results
    input  wire [                  BANKS-1:0] bank_rsp_valid,
    input  wire [    BANKS*$clog2(LANES)-1:0] bank_rsp_lane,
    input  wire [  BANKS*`NH_SPAD_WORD_W-1:0] bank_rsp_data,
    input  wire [                  BANKS-1:0] bank_rsp_poison,
    // Lane responses (registered)
    output wire [                  LANES-1:0] rsp_valid,
    output wire [  LANES*`NH_SPAD_WORD_W-1:0] rsp_rdata,
    output wire [                  LANES-1:0] rsp_poison
);

  localparam integer LANE_W = $clog2(LANES);
  localparam integer DATA_W = `NH_SPAD_WORD_W;

  generate
    if (BANKS < 1 || LANES < 2) begin : g_check_params
      $fatal(1, "nh_spad_rsp: BANKS must be at least 1 and LANES at least 2");
    end
  endgenerate

  // Reset is used by the valid flags only.
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE_ID = l;
      reg              valid_reg;
      reg              valid_next;
      reg [DATA_W-1:0] data_reg;
      reg [DATA_W-1:0] data_next;
      reg              poison_reg;
      reg              poison_next;
      integer          b;

      always @* begin
        valid_next  = 1'b0;
        data_next   = {DATA_W{1'b0}};
        poison_next = 1'b0;
        for (b = 0; b < BANKS; b = b + 1) begin
          if (bank_rsp_valid[b] && bank_rsp_lane[b*LANE_W+:LANE_W] == LANE_ID) begin
            valid_next  = 1'b1;
            data_next   = data_next | bank_rsp_data[b*DATA_W+:DATA_W];
            poison_next = poison_next | bank_rsp_poison[b];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_next;
        end
      end

      always @(posedge clk) begin
        if (valid_next) begin
          data_reg   <= data_next;
          poison_reg <= poison_next;
        end
      end

      assign rsp_valid[l]              = valid_reg;
      assign rsp_rdata[l*DATA_W+:DATA_W] = data_reg;
      assign rsp_poison[l]             = poison_reg;
    end
  endgenerate

endmodule

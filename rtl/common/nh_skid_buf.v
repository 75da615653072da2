// nh_skid_buf: two-entry skid buffer that registers a valid/ready channel in
// both directions at full throughput.
// Latency: one cycle from s to m. Throughput: one transfer per cycle.
// Handshakes: s_valid/s_ready and m_valid/m_ready. s_ready comes from its
// own flop, loaded with the inverse of the next skid-entry valid, so it does
// not depend on m_ready in the same cycle; m_valid and m_data come from the
// output registers. When m_ready is low while an entry is accepted, the entry
// waits in the skid register and moves to the output when the output
// empties.
// Reset: the reset clears the s_ready flop, so s_ready is low from the first
// edge at which rst is sampled high until the first edge without it has
// passed (the cycle after the reset): no entry is taken in a reset cycle.
`include "nh_defs.vh"

module nh_skid_buf #(
    parameter integer W = 8
) (
    // Clock and reset
    input  wire         clk,
    input  wire         rst,
    // Input channel
    input  wire         s_valid,
    output wire         s_ready,
    input  wire [W-1:0] s_data,
    // Output channel
    output wire         m_valid,
    input  wire         m_ready,
    output wire [W-1:0] m_data
);

  generate
    if (W < 1) begin : g_check_w
      $fatal(1, "nh_skid_buf: W must be at least 1");
    end
  endgenerate

  reg         out_valid_reg;
  reg         out_valid_next;
  reg [W-1:0] out_data_reg;
  reg         skid_valid_reg;
  reg         skid_valid_next;
  reg [W-1:0] skid_data_reg;
  reg         load_out;
  reg         load_out_from_skid;
  reg         load_skid;
  reg         s_ready_reg;
  wire        s_fire;
  wire        out_free;

  // Outside the cycle after a reset, s_ready_reg equals ~skid_valid_reg.
  assign s_fire   = s_valid & s_ready_reg;
  // The output register can take a new entry when empty or being popped.
  assign out_free = ~out_valid_reg | m_ready;

  always @* begin
    load_out           = 1'b0;
    load_out_from_skid = 1'b0;
    load_skid          = 1'b0;
    if (out_free) begin
      if (skid_valid_reg) begin
        load_out_from_skid = 1'b1;
      end else if (s_fire) begin
        load_out = 1'b1;
      end
    end else if (s_fire) begin
      load_skid = 1'b1;
    end
  end

  always @* begin
    out_valid_next = out_valid_reg;
    if (out_free) begin
      out_valid_next = skid_valid_reg | s_fire;
    end
  end

  always @* begin
    skid_valid_next = skid_valid_reg;
    if (load_out_from_skid) begin
      skid_valid_next = 1'b0;
    end else if (load_skid) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg  <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg    <= 1'b0;
    end else begin
      out_valid_reg  <= out_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg    <= ~skid_valid_next;
    end
  end

  always @(posedge clk) begin
    if (load_out) begin
      out_data_reg <= s_data;
    end else if (load_out_from_skid) begin
      out_data_reg <= skid_data_reg;
    end
  end

  always @(posedge clk) begin
    if (load_skid) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

endmodule

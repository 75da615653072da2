// nh_dma_axi_arb: round-robin arbiter with a registered output for one
// request channel of the DMA (AXI AR requests from the channels and the
// command processor port, or channel bursts into the write-side builder).
// Function: N requesters present req_valid with their payload; one is
// granted per cycle, round robin, when the output register is empty or is
// being taken, and its payload is loaded into the output register.
// Latency: one cycle from grant to m_valid.
// Handshakes: req_valid/req_ready per requester (req_ready is the grant of
// a loading cycle); m_valid/m_ready on the output, m_valid and m_data from
// flops. block (abort) stops new grants; a loaded output stays valid until
// taken, as AXI requires, unless drop empties it (internal channels only).
// load and grant tell the caller which requester was taken, for the side
// effects of the grant (ID allocation, contexts).
`include "nh_defs.vh"
module nh_dma_axi_arb #(
    parameter integer N  = 5,
    parameter integer PW = 8
) (
    // Clock and reset
    input  wire            clk,
    input  wire            rst,
    // Requesters
    input  wire [   N-1:0] req_valid,
    output wire [   N-1:0] req_ready,
    input  wire [ N*PW-1:0] req_data,
    input  wire            block,
    input  wire            drop,
    // Grant information for the caller
    output wire            load,
    output wire [   N-1:0] grant,
    // Registered output
    output wire            m_valid,
    input  wire            m_ready,
    output wire [  PW-1:0] m_data
);
  generate
    if (N < 1 || PW < 1) begin : g_check_params
      $fatal(1, "nh_dma_axi_arb: N and PW must be at least 1");
    end
  endgenerate

  reg           out_valid_reg;
  reg           out_valid_next;
  reg  [PW-1:0] out_data_reg;
  reg  [PW-1:0] out_data_next;
  wire [ N-1:0] req_eff;
  wire          room;
  integer       i;

  assign req_eff = block ? {N{1'b0}} : req_valid;
  assign room    = ~out_valid_reg | m_ready;
  assign load    = room & (req_eff != {N{1'b0}});

  nh_arb_rr #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst    (rst),
      .req    (req_eff),
      .grant  (grant),
      .advance(load)
  );

  assign req_ready = load ? grant : {N{1'b0}};

  // Payload of the one-hot grant (AND-OR multiplexer).
  always @* begin
    out_data_next = out_data_reg;
    if (load) begin
      out_data_next = {PW{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        out_data_next = out_data_next | (req_data[i*PW+:PW] & {PW{grant[i]}});
      end
    end
  end

  always @* begin
    out_valid_next = out_valid_reg;
    if (drop) begin
      out_valid_next = 1'b0;
    end else if (load) begin
      out_valid_next = 1'b1;
    end else if (m_ready) begin
      out_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_reg <= out_data_next;
    end
  end

  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;
endmodule

// nh_fifo_ram: synchronous FIFO of DEPTH entries of W bits with storage in
// nh_ram_1r1w. RAM read data is registered into a three-entry flop output
// queue before it reaches m_data, so no RAM output drives logic directly.
// Latency: an entry pushed into an empty FIFO in cycle t is at m_data in
// cycle t+3 (RAM write, RAM read, output queue). Throughput: one push and
// one pop per cycle.
// Handshakes: s_valid/s_ready and m_valid/m_ready as nh_fifo_flop; s_ready
// comes from the full register, m_valid from the output queue's state. A
// RAM read is issued only when the output queue has room for its data
// counting the read in flight, so m_ready does not reach the RAM.
// count: entries held (RAM, read in flight and output queue), at most DEPTH.
`include "nh_defs.vh"

module nh_fifo_ram #(
    parameter integer W     = 8,
    parameter integer DEPTH = 16
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Push side
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [              W-1:0] s_data,
    // Pop side
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [              W-1:0] m_data,
    // Fill level
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam integer PTR_LAST_I = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_I[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH[CNT_W-1:0];
  // Output queue depth: one entry being popped, one arriving from the RAM
  // and one for the read issued in the same cycle.
  localparam integer OUT_DEPTH = 3;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam [OUT_CNT_W-1:0] OUT_LIMIT = OUT_DEPTH[OUT_CNT_W-1:0];

  generate
    if (W < 1 || DEPTH < 2) begin : g_check_params
      $fatal(1, "nh_fifo_ram: W must be at least 1 and DEPTH at least 2");
    end
  endgenerate

  reg  [    PTR_W-1:0] wr_ptr_reg;
  reg  [    PTR_W-1:0] wr_ptr_next;
  reg  [    PTR_W-1:0] rd_ptr_reg;
  reg  [    PTR_W-1:0] rd_ptr_next;
  reg  [    CNT_W-1:0] ram_count_reg;
  reg  [    CNT_W-1:0] ram_count_next;
  reg  [    CNT_W-1:0] count_reg;
  reg  [    CNT_W-1:0] count_next;
  reg                  full_reg;
  reg                  rd_pending_reg;
  wire                 push;
  wire                 pop;
  wire                 rd_issue;
  wire [    W-1:0]     ram_rd_data;
  wire                 unused_out_s_ready;
  wire [OUT_CNT_W-1:0] out_count;
  wire [OUT_CNT_W-1:0] out_committed;

  assign push = s_valid & ~full_reg;
  assign pop  = m_valid & m_ready;

  // Entries of the output queue plus the read whose data arrives this cycle.
  assign out_committed = out_count + {{(OUT_CNT_W - 1) {1'b0}}, rd_pending_reg};
  assign rd_issue = (ram_count_reg != {CNT_W{1'b0}}) && (out_committed < OUT_LIMIT);

  // A read is issued only for an entry written in an earlier cycle, so the
  // read and write addresses of one cycle never collide.
  always @* begin
    wr_ptr_next = wr_ptr_reg;
    if (push) begin
      wr_ptr_next = (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
  end

  always @* begin
    rd_ptr_next = rd_ptr_reg;
    if (rd_issue) begin
      rd_ptr_next = (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
  end

  always @* begin
    ram_count_next = ram_count_reg;
    if (push && !rd_issue) begin
      ram_count_next = ram_count_reg + 1'b1;
    end else if (rd_issue && !push) begin
      ram_count_next = ram_count_reg - 1'b1;
    end
  end

  always @* begin
    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {PTR_W{1'b0}};
      rd_ptr_reg     <= {PTR_W{1'b0}};
      ram_count_reg  <= {CNT_W{1'b0}};
      count_reg      <= {CNT_W{1'b0}};
      full_reg       <= 1'b0;
      rd_pending_reg <= 1'b0;
    end else begin
      wr_ptr_reg     <= wr_ptr_next;
      rd_ptr_reg     <= rd_ptr_next;
      ram_count_reg  <= ram_count_next;
      count_reg      <= count_next;
      full_reg       <= (count_next == CNT_FULL);
      rd_pending_reg <= rd_issue;
    end
  end

  nh_ram_1r1w #(
      .WORDS(DEPTH),
      .W    (W)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (rd_issue),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // The credit check above guarantees room, so the queue is never full
  // when rd_pending_reg is (checked by the bound assertions).
  nh_fifo_flop #(
      .W    (W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_pending_reg),
      .s_ready(unused_out_s_ready),
      .s_data (ram_rd_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (out_count)
  );

  assign s_ready = ~full_reg;
  assign count   = count_reg;

endmodule

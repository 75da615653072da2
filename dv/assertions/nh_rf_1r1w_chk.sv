// nh_rf_1r1w_chk: concurrent assertion for nh_rf_1r1w, attached with bind.
// Keeps a reference array of the words written and checks that a read with
// rd_en at an edge presents, from the next edge on, the word last written to
// that address before the read edge (read before write), held until the
// next read. Words never written and reads at or above WORDS are undefined
// and not checked. The array has no reset, so the reference starts empty.
module nh_rf_1r1w_chk #(
    parameter int WORDS = 256,
    parameter int W     = 32
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(WORDS)-1:0] wr_addr,
    input logic [            W-1:0] wr_data,
    input logic                     rd_en,
    input logic [$clog2(WORDS)-1:0] rd_addr,
    input logic [            W-1:0] rd_data
);

  localparam int AW1 = $clog2(WORDS) + 1;
  localparam logic [AW1-1:0] WORDS_A = AW1'(WORDS);

  logic [    W-1:0] ref_mem_reg    [WORDS];
  logic [WORDS-1:0] ref_written_reg;
  logic [    W-1:0] rd_expect_reg;
  logic             rd_checked_reg;

  initial begin
    ref_written_reg = '0;
    rd_checked_reg  = 1'b0;
  end

  always @(posedge clk) begin
    if (wr_en && AW1'(wr_addr) < WORDS_A) begin
      ref_mem_reg[wr_addr]     <= wr_data;
      ref_written_reg[wr_addr] <= 1'b1;
    end
  end

  // The reference read takes the word before this edge's write.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_checked_reg <= AW1'(rd_addr) < WORDS_A && ref_written_reg[rd_addr];
      rd_expect_reg  <= ref_mem_reg[rd_addr];
    end
  end

  a_read_data :
  assert property (@(posedge clk) rd_checked_reg |-> rd_data == rd_expect_reg);

endmodule

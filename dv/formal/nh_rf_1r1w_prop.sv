// nh_rf_1r1w_prop: formal property wrapper of nh_rf_1r1w in its register-file
// branch (WORDS * W at most the flop limit): every word a register on a
// gated clock, the read register on a gated clock. clk, the write port and
// the read port are free inputs (multiclock): each formal step may change
// any of them, in either clock phase. Until the first rising edge of clk,
// clk is low, so that no edge is seen from an unknown earlier clock level.
// The array has no reset and rst is free.
// Interface properties, against a reference array kept here: a read with
// rd_en at an edge presents, from that edge on, the word last written to
// that address before the edge (read before write: a write at the same edge
// is not seen), and rd_data holds until the next read. Words never written
// and reads at or above WORDS are not checked (undefined).
// Lemmas: each written word register holds the reference word; they name
// cell registers.
module nh_rf_1r1w_prop #(
    parameter int WORDS = 4,
    parameter int W     = 4
) (
    // Clock and reset (the array ignores rst)
    input logic                     clk,
    input logic                     rst,
    // Write port
    input logic                     wr_en,
    input logic [$clog2(WORDS)-1:0] wr_addr,
    input logic [            W-1:0] wr_data,
    // Read port
    input logic                     rd_en,
    input logic [$clog2(WORDS)-1:0] rd_addr
);

  localparam int AW = $clog2(WORDS);
  localparam int AW1 = AW + 1;
  localparam logic [AW1-1:0] WORDS_A = AW1'(WORDS);

  logic [W-1:0] rd_data;

  nh_rf_1r1w #(
      .WORDS(WORDS),
      .W    (W)
  ) dut (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // -------------------------------------------------------------------------
  // Formal start: clk low until its first rising edge.
  // -------------------------------------------------------------------------
  logic init_reg;

  // Formal initial state of the base case; induction starts from any state.
  initial begin
    init_reg = 1'b1;
  end

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always_comb begin
    if (init_reg) begin
      m_start_low : assume (!clk);
    end
  end

  // -------------------------------------------------------------------------
  // Reference array and expected read word
  // -------------------------------------------------------------------------
  logic [    W-1:0] ref_mem_reg  [WORDS];
  logic [WORDS-1:0] ref_written_reg;
  logic [    W-1:0] rd_expect_reg;
  logic             rd_checked_reg;
  logic             wr_in_range;
  logic             rd_in_range;

  assign wr_in_range = AW1'(wr_addr) < WORDS_A;
  assign rd_in_range = AW1'(rd_addr) < WORDS_A;

  initial begin
    ref_written_reg = '0;
    rd_checked_reg  = 1'b0;
  end

  always @(posedge clk) begin
    if (wr_en && wr_in_range) begin
      ref_mem_reg[wr_addr]     <= wr_data;
      ref_written_reg[wr_addr] <= 1'b1;
    end
  end

  // The reference read takes the word before this edge's write.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_checked_reg <= rd_in_range && ref_written_reg[rd_addr];
      rd_expect_reg  <= ref_mem_reg[rd_addr];
    end
  end

  // -------------------------------------------------------------------------
  // Interface property, checked at every formal step
  // -------------------------------------------------------------------------
  always_comb begin
    if (rd_checked_reg) begin
      a_read_data : assert (rd_data == rd_expect_reg);
    end
  end

  // -------------------------------------------------------------------------
  // Reachability of the checked situations (cover task)
  // -------------------------------------------------------------------------
  logic rd_hit_written_reg;

  initial begin
    rd_hit_written_reg = 1'b0;
  end

  // A read of a word at the edge that writes it again with other data.
  always @(posedge clk) begin
    if (rd_en && wr_en && rd_addr == wr_addr && rd_in_range && ref_written_reg[rd_addr] &&
        wr_data != ref_mem_reg[rd_addr]) begin
      rd_hit_written_reg <= 1'b1;
    end
  end

  always_comb begin
    c_read_before_write : cover (rd_hit_written_reg && rd_checked_reg);
    c_all_written : cover (ref_written_reg == '1 && rd_checked_reg);
  end

  // -------------------------------------------------------------------------
  // Lemmas on the cell's registers, checked at every formal step
  // -------------------------------------------------------------------------
  for (genvar a = 0; a < WORDS; a++) begin : g_word
    always_comb begin
      if (ref_written_reg[a]) begin
        l_word_stored : assert (dut.g_flops.word[a] == ref_mem_reg[a]);
      end
    end
  end

endmodule

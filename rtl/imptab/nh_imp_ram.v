// nh_imp_ram: table RAM of the importance tables with its two users. The
// update pipeline (nh_imp_upd: the attention streams and the IMP_ADD values)
// owns the RAM by default; the engine side (table command walks of
// nh_imptab, or the selector while it owns the tables) takes it only when
// the update pipeline is empty, holds the pipeline's input while it needs
// the RAM, and keeps the RAM while it needs it.
// Latency: ownership one cycle after the need with an empty pipeline; RAM
// reads one cycle (nh_ram_1r1w); updates as nh_imp_upd.
// Handshakes: streams and the add feed valid/ready (nh_imp_upd);
// sel_own_req level, sel_own level when granted; engine reads and writes
// are single-cycle enables, legal while own is high.
`include "nh_defs.vh"

module nh_imp_ram #(
    parameter integer SEL_CMPS   = 8,
    parameter integer MAX_TOKENS = 4096,
    parameter integer MAX_HEADS  = 16,
    // Derived (nh_imptab's)
    parameter integer WORDS      = (MAX_TOKENS + MAX_HEADS) / SEL_CMPS,
    parameter integer WA_W       = $clog2(WORDS),
    parameter integer TI_W       = $clog2(MAX_TOKENS / 2),
    parameter integer HI_W       = (MAX_HEADS > 1) ? $clog2(MAX_HEADS) : 1,
    parameter integer EI_W       = $clog2(MAX_TOKENS + MAX_HEADS)
) (
    // Clock and reset
    input  wire                   clk,
    input  wire                   rst,
    // Attention sequencer streams
    input  wire                   imp_tok_valid,
    output wire                   imp_tok_ready,
    input  wire [       TI_W-1:0] imp_tok_pair,
    input  wire [            1:0] imp_tok_mask,
    input  wire [           63:0] imp_tok_data,
    input  wire                   imp_head_valid,
    output wire                   imp_head_ready,
    input  wire [       HI_W-1:0] imp_head_index,
    input  wire [           31:0] imp_head_data,
    // IMP_ADD values into the update pipeline
    input  wire                   add_valid,
    output wire                   add_ready,
    input  wire [       EI_W-1:0] add_entry,
    input  wire [           31:0] add_data,
    output wire                   upd_idle,
    output wire                   upd_wrote,
    // Engine side: need of the RAM (a table walk or the selector), owner
    input  wire                   eng_need,
    input  wire                   sel_own_req,
    output wire                   sel_own,
    output wire                   own,
    // Engine accesses: selector reads, store reads, clear and load writes
    input  wire                   sel_rd_en,
    input  wire [       WA_W-1:0] sel_rd_addr,
    input  wire                   st_rd,
    input  wire [       WA_W-1:0] st_rd_addr,
    input  wire                   clr_wr,
    input  wire [       WA_W-1:0] clr_addr,
    input  wire                   ld_wr,
    input  wire [       WA_W-1:0] ld_wr_addr,
    input  wire [SEL_CMPS*32-1:0] ld_wr_data,
    // Read data (one cycle after the read) and an engine access this cycle
    output wire [SEL_CMPS*32-1:0] ram_rd_data,
    output wire                   eng_access
);

  localparam integer DW = SEL_CMPS * 32;

  generate
    if (WORDS < 2 || WA_W != $clog2(WORDS)) begin : g_bad_params
      $fatal(1, "nh_imp_ram: WORDS and WA_W do not match");
    end
  endgenerate

  wire upd_rd_en;
  wire [WA_W-1:0] upd_rd_addr;
  wire upd_wr_en;
  wire [WA_W-1:0] upd_wr_addr;
  wire [DW-1:0] upd_wr_data;

  // -------------------------------------------------------------------------
  // RAM ownership: the engine takes the RAM only with the update pipeline
  // empty, and keeps it while a command or the selector needs it.
  // -------------------------------------------------------------------------
  reg own_reg;
  always @(posedge clk) begin
    if (rst) begin
      own_reg <= 1'b0;
    end else begin
      own_reg <= eng_need && (own_reg || upd_idle);
    end
  end
  assign sel_own = own_reg && sel_own_req;
  assign own = own_reg;

  // -------------------------------------------------------------------------
  // Engine RAM port (store reads, clear and load writes, selector reads)
  // -------------------------------------------------------------------------
  reg eng_rd_en;
  reg [WA_W-1:0] eng_rd_addr;
  reg eng_wr_en;
  reg [WA_W-1:0] eng_wr_addr;
  reg [DW-1:0] eng_wr_data;
  always @* begin
    eng_rd_en = sel_own ? sel_rd_en : st_rd;
    eng_rd_addr = sel_own ? sel_rd_addr : st_rd_addr;
    eng_wr_en = 1'b0;
    eng_wr_addr = clr_addr;
    eng_wr_data = {DW{1'b0}};
    if (clr_wr && own_reg) begin
      eng_wr_en = 1'b1;
    end else if (ld_wr) begin
      eng_wr_en = 1'b1;
      eng_wr_addr = ld_wr_addr;
      eng_wr_data = ld_wr_data;
    end
  end

  // -------------------------------------------------------------------------
  // Table RAM and port multiplexing
  // -------------------------------------------------------------------------
  wire ram_rd_en = own_reg ? eng_rd_en : upd_rd_en;
  wire [WA_W-1:0] ram_rd_addr = own_reg ? eng_rd_addr : upd_rd_addr;
  wire ram_wr_en = own_reg ? eng_wr_en : upd_wr_en;
  wire [WA_W-1:0] ram_wr_addr = own_reg ? eng_wr_addr : upd_wr_addr;
  wire [DW-1:0] ram_wr_data = own_reg ? eng_wr_data : upd_wr_data;

  nh_ram_1r1w #(
      .WORDS(WORDS),
      .W    (DW)
  ) u_ram (
      .clk    (clk),
      .rst    (rst),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  assign eng_access = own_reg && (ram_rd_en || ram_wr_en);

  // -------------------------------------------------------------------------
  // Update pipeline (the attention streams and the IMP_ADD feed)
  // -------------------------------------------------------------------------
  nh_imp_upd #(
      .SEL_CMPS  (SEL_CMPS),
      .MAX_TOKENS(MAX_TOKENS),
      .MAX_HEADS (MAX_HEADS)
  ) u_upd (
      .clk        (clk),
      .rst        (rst),
      .tok_valid  (imp_tok_valid),
      .tok_ready  (imp_tok_ready),
      .tok_pair   (imp_tok_pair),
      .tok_mask   (imp_tok_mask),
      .tok_data   (imp_tok_data),
      .head_valid (imp_head_valid),
      .head_ready (imp_head_ready),
      .head_index (imp_head_index),
      .head_data  (imp_head_data),
      .add_valid  (add_valid),
      .add_ready  (add_ready),
      .add_entry  (add_entry),
      .add_data   (add_data),
      .hold       (eng_need),
      .idle       (upd_idle),
      .wrote      (upd_wrote),
      .ram_rd_en  (upd_rd_en),
      .ram_rd_addr(upd_rd_addr),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en  (upd_wr_en),
      .ram_wr_addr(upd_wr_addr),
      .ram_wr_data(upd_wr_data)
  );

endmodule

// nh_topk_emit: keep-list writer of the top-k selector. Each input group is
// one table word of the final pass: the kept lanes and the index of lane 0.
// The kept indices are compacted (nh_topk_compact), registered, and written
// into a circular index buffer of 8*SEL_CMPS u16 entries; every four
// entries leave as one scratchpad word of the list (slot word 1 + j). After
// fin, the last partial list word goes with the byte mask of its indices,
// then the header word {32'h0, HEAD_MASK, COUNT} at the slot's first word.
// room tells the selector that the buffer takes five more groups.
// Latency: group in cycle t, in the buffer in cycle t + 2, its word
// requested from cycle t + 2 on. Handshakes: scratchpad lane requests from
// a flop register (valid gated by abort_req), c_req_ready captured into
// flops; start, fin and done pulses.
`include "nh_defs.vh"

module nh_topk_emit #(
    parameter integer SEL_CMPS = 8,
    parameter integer WADDR_W  = 16
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      abort_req,
    // Select start (clears the counters) and slot
    input  wire                      start,
    input  wire [       WADDR_W-1:0] slot_word,
    // Final-pass groups
    input  wire                      in_valid,
    input  wire [      SEL_CMPS-1:0] in_keep,
    input  wire [              15:0] in_base,
    input  wire                      fin,
    input  wire [              15:0] head_mask,
    output wire                      room,
    // Completion: header write granted
    output reg                       done,
    output wire [              16:0] kept,
    // Scratchpad write requests
    output reg                       req_valid,
    input  wire                      req_ready,
    output reg  [       WADDR_W-1:0] req_addr,
    output reg  [              63:0] req_wdata,
    output reg  [               7:0] req_wmask,
    output wire                      progress
);

  localparam integer DEPTH = 8 * SEL_CMPS;
  localparam integer PW = $clog2(DEPTH);
  localparam integer CW = $clog2(SEL_CMPS + 1);
  localparam integer ROOM_I = 3 * SEL_CMPS;
  localparam [PW:0] ROOM_MAX = ROOM_I[PW:0];
  localparam [PW:0] FOUR = 4;
  localparam [PW-1:0] PTR_2 = 2;
  localparam [PW-1:0] PTR_3 = 3;
  localparam [PW-1:0] PTR_4 = 4;

  generate
    if (SEL_CMPS < 2 || (SEL_CMPS & (SEL_CMPS - 1)) != 0) begin : g_bad_params
      $fatal(1, "nh_topk_emit: SEL_CMPS must be a power of two of at least 2");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Compaction of the kept indices
  // -------------------------------------------------------------------------
  wire [SEL_CMPS*16-1:0] idx_in;
  wire [SEL_CMPS*16-1:0] idx_cmp;
  wire [CW-1:0] idx_cnt;
  genvar g;
  generate
    for (g = 0; g < SEL_CMPS; g = g + 1) begin : g_idx
      localparam integer GI = g;
      localparam [15:0] GV = GI[15:0];
      assign idx_in[g*16+:16] = in_base + GV;
    end
  endgenerate

  nh_topk_compact #(
      .N(SEL_CMPS),
      .W(16)
  ) u_compact (
      .in   (idx_in),
      .mask (in_keep),
      .out  (idx_cmp),
      .count(idx_cnt)
  );

  reg e_valid_reg;
  reg [SEL_CMPS*16-1:0] e_idx_reg;
  reg [CW-1:0] e_cnt_reg;
  reg [16:0] kept_reg;
  reg fin_reg;
  reg hdr_sent_reg;

  always @(posedge clk) begin
    if (rst || start || abort_req) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= in_valid && (idx_cnt != {CW{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      e_idx_reg <= idx_cmp;
      e_cnt_reg <= idx_cnt;
    end
  end

  // -------------------------------------------------------------------------
  // Index buffer
  // -------------------------------------------------------------------------
  reg [15:0] buf_reg[0:DEPTH-1];
  reg [PW-1:0] wp_reg;
  reg [PW-1:0] rp_reg;
  reg [PW:0] cnt_reg;
  reg [WADDR_W-1:0] lw_reg;  // list words requested
  reg [WADDR_W-1:0] slot_reg;

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < DEPTH; p = p + 1) begin
      if (e_valid_reg && (p_off(p[PW-1:0]) < {{PW - CW + 1{1'b0}}, e_cnt_reg})) begin
        buf_reg[p] <= e_idx_reg[p_off(p[PW-1:0])*16+:16];
      end
    end
  end

  // Offset of buffer position q from the write pointer
  function [PW:0] p_off(input [PW-1:0] q);
    reg [PW-1:0] d;
    begin
      d = q - wp_reg;
      p_off = {1'b0, d};
    end
  endfunction

  // Word out: four entries from rp (a multiple of four)
  wire req_free = !req_valid || req_ready;
  wire have_word = (cnt_reg >= FOUR);
  wire tail = fin_reg && !e_valid_reg && (cnt_reg != {PW + 1{1'b0}}) && !have_word;
  wire send_list = req_free && (have_word || tail) && !abort_req;
  wire send_hdr = req_free && fin_reg && !e_valid_reg && (cnt_reg == {PW + 1{1'b0}}) &&
      !hdr_sent_reg && !send_list && !abort_req;
  wire [PW:0] taken = have_word ? FOUR : cnt_reg;
  reg [7:0] tail_mask;
  always @* begin
    case (cnt_reg[1:0])
      2'd1: tail_mask = 8'h03;
      2'd2: tail_mask = 8'h0F;
      default: tail_mask = 8'h3F;
    endcase
  end
  wire [PW-1:0] rp1 = rp_reg + 1'b1;
  wire [PW-1:0] rp2 = rp_reg + PTR_2;
  wire [PW-1:0] rp3 = rp_reg + PTR_3;
  wire [63:0] list_word = {buf_reg[rp3], buf_reg[rp2], buf_reg[rp1], buf_reg[rp_reg]};

  always @(posedge clk) begin
    if (rst || start || abort_req) begin
      wp_reg <= {PW{1'b0}};
      rp_reg <= {PW{1'b0}};
      cnt_reg <= {PW + 1{1'b0}};
      lw_reg <= {WADDR_W{1'b0}};
      kept_reg <= 17'd0;
      fin_reg <= 1'b0;
      hdr_sent_reg <= 1'b0;
    end else begin
      if (e_valid_reg) begin
        wp_reg <= wp_reg + {{PW - CW{1'b0}}, e_cnt_reg};
        kept_reg <= kept_reg + {{17 - CW{1'b0}}, e_cnt_reg};
      end
      cnt_reg <= cnt_reg + (e_valid_reg ? {{PW - CW + 1{1'b0}}, e_cnt_reg} : {PW + 1{1'b0}}) -
          (send_list ? taken : {PW + 1{1'b0}});
      if (send_list) begin
        rp_reg <= rp_reg + PTR_4;
        lw_reg <= lw_reg + 1'b1;
      end
      if (fin) begin
        fin_reg <= 1'b1;
      end
      if (send_hdr) begin
        hdr_sent_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      slot_reg <= slot_word;
    end
  end

  // -------------------------------------------------------------------------
  // Request register
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst || abort_req) begin
      req_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= req_valid && req_ready && hdr_sent_reg && (req_addr == slot_reg);
      if (req_free) begin
        req_valid <= send_list || send_hdr;
      end
    end
  end

  always @(posedge clk) begin
    if (send_list) begin
      req_addr <= slot_reg + lw_reg + 1'b1;
      req_wdata <= list_word;
      req_wmask <= have_word ? 8'hFF : tail_mask;
    end else if (send_hdr) begin
      req_addr <= slot_reg;
      req_wdata <= {32'd0, head_mask, kept_reg[15:0]};
      req_wmask <= 8'hFF;
    end
  end

  assign room = (cnt_reg <= ROOM_MAX);
  assign kept = kept_reg;
  assign progress = req_valid && req_ready;

  wire unused_kept = kept_reg[16];

endmodule

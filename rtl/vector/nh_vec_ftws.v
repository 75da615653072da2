// nh_vec_ftws: working set of the function evaluation unit's lane path.
// Function: two slots of one function-table region each (NH_FTAB_SEGS
// 64-bit words, each a register on a gated clock (nh_cg_reg), all words
// presented to every lane), a tag per slot (region, valid) and the regions
// the current command needs (ws_regions, taken at ws_req). While a needed
// region is not held, a refill reads its words through the table read port
// (rd_*: one request, taken at rd_grant; the word returns NH_FTAB_RD_LAT
// cycles later on rd_data) into a slot that holds no needed region; the tag
// is valid once every word is written.
// inv_valid drops the tags of inv_regions (an FTAB_LOAD starts) and
// restarts a refill of such a region from its first word.
// Handshakes: ws_req is a pulse with ws_regions; ws_ready (a flop) is high,
// from the cycle after ws_req, while every needed region is held.
// Latency: a refill of one region takes 64 granted reads and
// NH_FTAB_RD_LAT + 1 cycles after the last grant; ws_ready follows the tag
// by one cycle. At most two regions can be needed at once.
// Hazard: a slot is written only while its tag is not valid, only a slot
// that holds no region of the current need is refilled, and a refill starts
// only while lane_busy is low (no lane vector before its segment read).
`include "nh_defs.vh"

module nh_vec_ftws (
    input wire clk,
    input wire rst,
    // Working-set request of a command and its readiness
    input wire [`NH_FTAB_REGIONS-1:0] ws_regions,
    input wire ws_req,
    output wire ws_ready,
    // An FTAB_LOAD of these regions starts
    input wire inv_valid,
    input wire [`NH_FTAB_REGIONS-1:0] inv_regions,
    // A lane vector is accepted or has not yet read its segment
    input wire lane_busy,
    // Refill reads of the table
    output wire rd_valid,
    output wire [7:0] rd_addr,
    input wire rd_grant,
    input wire [`NH_SPAD_WORD_W-1:0] rd_data,
    // A refill word is due on rd_data in this cycle (checker)
    output wire rd_due,
    // Working set: slot s word i in bits 64 * (SEGS * s + i) and up
    output wire [2*`NH_FTAB_SEGS*`NH_SPAD_WORD_W-1:0] ws_data,
    // Bit g: region g is held in slot 1; regions held (tag valid)
    output wire [`NH_FTAB_REGIONS-1:0] rgn_slot1,
    output wire [`NH_FTAB_REGIONS-1:0] held,
    // A refill is running (checker)
    output wire fill_busy
);

  localparam integer NREG = `NH_FTAB_REGIONS;
  localparam integer SEGS = `NH_FTAB_SEGS;
  localparam integer SEG_W = `NH_FTAB_SEG_BITS;
  localparam integer CNT_W = SEG_W + 1;
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam integer DL = `NH_FTAB_RD_LAT;
  localparam integer NSLOT = 2;
  localparam [CNT_W-1:0] CNT_END = SEGS[CNT_W-1:0];

  generate
    if (NREG != 4 || SEGS != (1 << SEG_W) || SEG_W + 2 != 8 || DL < 2) begin : g_param_check
      $fatal(1, "nh_vec_ftws: function-table layout or read latency not supported");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Tags, need and refill state
  // -------------------------------------------------------------------------
  reg [NSLOT-1:0] tag_v_reg;
  reg [NSLOT-1:0] tag_v_next;
  reg [1:0] tag_g_reg[0:NSLOT-1];
  reg [1:0] tag_g_next[0:NSLOT-1];
  reg [NREG-1:0] need_reg;
  reg [NREG-1:0] need_next;
  reg fill_reg;
  reg fill_next;
  reg fill_slot_reg;
  reg fill_slot_next;
  reg [1:0] fill_g_reg;
  reg [1:0] fill_g_next;
  reg [CNT_W-1:0] iss_reg;
  reg [CNT_W-1:0] iss_next;
  reg ready_reg;
  reg [DL-1:0] dl_v_reg;

  function automatic [NREG-1:0] held_of(input [NSLOT-1:0] v, input [1:0] g0, input [1:0] g1);
    begin
      held_of = ({{(NREG - 1) {1'b0}}, v[0]} << g0) | ({{(NREG - 1) {1'b0}}, v[1]} << g1);
    end
  endfunction

  function automatic [1:0] lowest(input [NREG-1:0] mask);
    integer k;
    begin
      lowest = 2'd0;
      for (k = NREG - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest = k[1:0];
        end
      end
    end
  endfunction

  wire [NREG-1:0] held_now = held_of(tag_v_reg, tag_g_reg[0], tag_g_reg[1]);
  // A slot can take a refill when it holds no needed region.
  wire free0 = !tag_v_reg[0] || !need_reg[tag_g_reg[0]];
  wire free1 = !tag_v_reg[1] || !need_reg[tag_g_reg[1]];
  wire [NREG-1:0] missing = need_reg & ~held_now;
  // A refill starts only while no lane vector is between its acceptance and
  // its segment read: the victim's tag, and with it the slot a vector of the
  // previous command selects, changes at the start.
  wire start = !fill_reg && !lane_busy && (missing != {NREG{1'b0}}) && (free0 || free1);
  wire start_slot = !free0;
  wire [1:0] start_g = lowest(missing);
  // A refill whose region is no longer needed stops issuing.
  wire fill_live = fill_reg && need_reg[fill_g_reg];
  wire restart = fill_reg && inv_valid && inv_regions[fill_g_reg];
  wire dl_empty = dl_v_reg == {DL{1'b0}};
  wire done = fill_live && (iss_reg == CNT_END) && dl_empty && !restart;
  wire issue = rd_grant && fill_live && (iss_reg != CNT_END);

  always @* begin
    need_next = ws_req ? ws_regions : need_reg;
  end

  always @* begin
    fill_next = fill_reg;
    fill_slot_next = fill_slot_reg;
    fill_g_next = fill_g_reg;
    iss_next = iss_reg + {{(CNT_W - 1) {1'b0}}, issue};
    if (fill_reg && !fill_live) begin
      fill_next = 1'b0;
    end
    if (done) begin
      fill_next = 1'b0;
    end
    if (restart) begin
      iss_next = {CNT_W{1'b0}};
    end
    if (start) begin
      fill_next = 1'b1;
      fill_slot_next = start_slot;
      fill_g_next = start_g;
      iss_next = {CNT_W{1'b0}};
    end
  end

  integer s;
  always @* begin
    tag_v_next = tag_v_reg;
    for (s = 0; s < NSLOT; s = s + 1) begin
      tag_g_next[s] = tag_g_reg[s];
      if (start && (start_slot == s[0])) begin
        tag_v_next[s] = 1'b0;
        tag_g_next[s] = start_g;
      end
      if (done && (fill_slot_reg == s[0])) begin
        tag_v_next[s] = 1'b1;
      end
      if (inv_valid && inv_regions[tag_g_reg[s]]) begin
        tag_v_next[s] = 1'b0;
      end
    end
  end

  wire [NREG-1:0] held_next = held_of(tag_v_next, tag_g_next[0], tag_g_next[1]);

  always @(posedge clk) begin
    if (rst) begin
      tag_v_reg <= {NSLOT{1'b0}};
      tag_g_reg[0] <= 2'd0;
      tag_g_reg[1] <= 2'd0;
      need_reg <= {NREG{1'b0}};
      fill_reg <= 1'b0;
      fill_slot_reg <= 1'b0;
      fill_g_reg <= 2'd0;
      iss_reg <= {CNT_W{1'b0}};
      // No region is needed after reset.
      ready_reg <= 1'b1;
    end else begin
      tag_v_reg <= tag_v_next;
      tag_g_reg[0] <= tag_g_next[0];
      tag_g_reg[1] <= tag_g_next[1];
      need_reg <= need_next;
      fill_reg <= fill_next;
      fill_slot_reg <= fill_slot_next;
      fill_g_reg <= fill_g_next;
      iss_reg <= iss_next;
      ready_reg <= (need_next & ~held_next) == {NREG{1'b0}};
    end
  end

  assign rd_valid = fill_live && (iss_reg != CNT_END);
  assign rd_addr = {fill_g_reg, iss_reg[SEG_W-1:0]};
  assign ws_ready = ready_reg;
  assign held = held_now;
  assign rgn_slot1 = held_of({tag_v_reg[1], 1'b0}, 2'd0, tag_g_reg[1]);
  assign fill_busy = fill_reg;

  // -------------------------------------------------------------------------
  // Delay line of granted refill reads: the word of a read granted in cycle
  // t is on rd_data in t + NH_FTAB_RD_LAT. Reads of a stopped or restarted
  // refill still write their slot: the slot's tag is not valid, and the
  // words of the restarted refill return later and overwrite them.
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      dl_v_reg <= {DL{1'b0}};
    end else begin
      dl_v_reg <= {dl_v_reg[DL-2:0], issue};
    end
  end

  // Stage d holds the slot and segment of a granted read (SEG_W + 1 bits),
  // on a clock gated by the valid bit that loads it.
  wire [DL*(SEG_W+1)-1:0] dl_word;
  wire [DL-1:0] dl_load = {dl_v_reg[DL-2:0], issue};
  wire [DL*(SEG_W+1)-1:0] dl_in = {
    dl_word[(DL-1)*(SEG_W+1)-1:0], fill_slot_reg, iss_reg[SEG_W-1:0]
  };

  genvar d;
  generate
    for (d = 0; d < DL; d = d + 1) begin : g_dl
      nh_cg_reg #(
          .W(SEG_W + 1)
      ) u_dl_reg (
          .clk(clk),
          .en (dl_load[d]),
          .d  (dl_in[d*(SEG_W+1)+:SEG_W+1]),
          .q  (dl_word[d*(SEG_W+1)+:SEG_W+1])
      );
    end
  endgenerate

  wire wr_en = dl_v_reg[DL-1];
  wire [SEG_W:0] wr_word = dl_word[(DL-1)*(SEG_W+1)+:SEG_W+1];
  assign rd_due = wr_en;

  // -------------------------------------------------------------------------
  // Slot words: 64 bits each on a clock gated by the word's write select
  // (no hold multiplexer). The select and rd_data come from flops on clk.
  // -------------------------------------------------------------------------
  genvar w;
  generate
    for (w = 0; w < NSLOT * SEGS; w = w + 1) begin : g_word
      nh_cg_reg #(
          .W(WORD_W)
      ) u_word_reg (
          .clk(clk),
          .en (wr_en && (wr_word == w)),
          .d  (rd_data),
          .q  (ws_data[w*WORD_W+:WORD_W])
      );
    end
  endgenerate

endmodule

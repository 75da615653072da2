// nh_vec_ftab: function table of the vector unit and its FTAB_LOAD engine.
// Function: one nh_ram_sp of NH_FTAB_WORDS 64-bit words (NH_FTAB_REGIONS
// regions of NH_FTAB_SEGS segments) and one loaded bit per region. A load
// (ld_start) clears the loaded bits of its regions, reads the packed image
// word by word through VEC scratchpad lane 0 (tbl_*: the store's request
// register takes a read when tbl_valid is high), tracks each granted read in
// a delay line of NH_SPAD_RD_LAT stages, registers the response and writes
// it to word 64g + i of its region (one RAM write per cycle). After the last
// write ld_done pulses; the loaded bits are set at the same edge unless a
// response was poisoned (ld_poison, ld_pois_addr: byte address of the first).
// Read port (ft_rd_*, the function evaluation unit): a read is accepted
// (ft_rd_valid and ft_rd_ready) only while no load starts or runs and no
// RAM write is due, and its word is on ft_rd_data with ft_rd_rvalid
// NH_FTAB_RD_LAT cycles later (the RAM's read register, then an output
// register). So reads never meet a load's writes.
// Handshakes: ld_start only while idle (ld_busy low); tbl_take, tbl_grant
// from lane 0's request register. Latency: ld_done follows the grant of the
// last read by NH_SPAD_RD_LAT + 2. Abort: the load stops in the first cycle
// (ld_ab_poison if a response was poisoned before it), its regions stay not
// loaded; the delay line shifts on and rd_pending holds until it is empty.
`include "nh_defs.vh"

module nh_vec_ftab #(
    parameter integer SPAD_KB = 512,
    // Derived widths (checked at elaboration; not to be overridden)
    parameter integer WADDR_W = $clog2(SPAD_KB * 128),
    parameter integer BADDR_W = WADDR_W + 3
) (
    input wire clk,
    input wire rst,
    input wire abort_req,
    // Load command from nh_vec_cmd
    input wire ld_start,
    input wire [`NH_FTAB_REGIONS-1:0] ld_regions,
    input wire [WADDR_W-1:0] ld_word,
    output wire ld_busy,
    output reg ld_done,
    output reg ld_poison,
    output reg [BADDR_W-1:0] ld_pois_addr,
    // The abort's first cycle drops a load that had a poisoned response
    output wire ld_ab_poison,
    // Regions whose last load completed without poison
    output wire [`NH_FTAB_REGIONS-1:0] loaded,
    // Image reads through lane 0 of nh_vec_store
    output wire tbl_valid,
    output wire [WADDR_W-1:0] tbl_addr,
    input wire tbl_take,
    input wire tbl_grant,
    // Lane 0 read response
    input wire rsp_valid,
    input wire [`NH_SPAD_WORD_W-1:0] rsp_rdata,
    input wire rsp_poison,
    // Reads granted and not yet answered (quiesce)
    output wire rd_pending,
    // Expected response in this cycle (checker)
    output wire dl_last_valid,
    // Table read port
    input wire ft_rd_valid,
    output wire ft_rd_ready,
    input wire [`NH_FTAB_ADDR_W-1:0] ft_rd_addr,
    output wire ft_rd_rvalid,
    output wire [`NH_SPAD_WORD_W-1:0] ft_rd_data
);

  localparam integer NREG = `NH_FTAB_REGIONS;
  localparam integer SEG_W = `NH_FTAB_SEG_BITS;
  localparam integer RIDX_W = $clog2(NREG);
  localparam integer TADDR_W = RIDX_W + SEG_W;
  // Image words of a load: up to NH_FTAB_WORDS, counted with one spare bit
  localparam integer CNT_W = TADDR_W + 1;
  localparam integer DL = `NH_SPAD_RD_LAT;
  localparam integer WORD_W = `NH_SPAD_WORD_W;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [NREG-1:0] RGN_ONE = 1;
  localparam [SEG_W-1:0] SEG_LAST = {SEG_W{1'b1}};
  localparam integer WADDR_EXP = $clog2(SPAD_KB * 128);

  generate
    if (WADDR_W != WADDR_EXP || BADDR_W != WADDR_W + 3 || NREG != 4 ||
        `NH_FTAB_WORDS != NREG * `NH_FTAB_SEGS || (1 << SEG_W) != `NH_FTAB_SEGS ||
        WADDR_W < CNT_W || DL < 2 || TADDR_W != `NH_FTAB_ADDR_W ||
        `NH_FTAB_RD_LAT != 2) begin : g_param_check
      $fatal(1, "nh_vec_ftab: illegal SPAD_KB or function-table layout");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Load state: read issue (image index, region of the read) and response
  // count. Both walk the image in order; responses return in grant order.
  // -------------------------------------------------------------------------
  reg active_reg;
  reg active_next;
  reg [NREG-1:0] regions_reg;
  reg [WADDR_W-1:0] base_reg;
  reg [CNT_W-1:0] total_reg;
  reg [CNT_W-1:0] iss_cnt_reg;
  reg [CNT_W-1:0] iss_cnt_next;
  reg [CNT_W-1:0] rsp_cnt_reg;
  reg [CNT_W-1:0] rsp_cnt_next;
  reg [RIDX_W-1:0] iss_rgn_reg;
  reg [RIDX_W-1:0] iss_rgn_next;
  reg [NREG-1:0] rem_reg;
  reg [NREG-1:0] rem_next;
  reg [NREG-1:0] loaded_reg;
  reg [NREG-1:0] loaded_next;
  reg poison_reg;
  reg poison_next;
  reg fin_reg;

  // Count of selected regions, and the lowest selected region of a mask
  function automatic [CNT_W-1:0] words_of(input [NREG-1:0] mask);
    integer k;
    begin
      words_of = {CNT_W{1'b0}};
      for (k = 0; k < NREG; k = k + 1) begin
        if (mask[k]) begin
          words_of = words_of + `NH_FTAB_SEGS;
        end
      end
    end
  endfunction

  function automatic [RIDX_W-1:0] lowest(input [NREG-1:0] mask);
    integer k;
    begin
      lowest = {RIDX_W{1'b0}};
      for (k = NREG - 1; k >= 0; k = k - 1) begin
        if (mask[k]) begin
          lowest = k[RIDX_W-1:0];
        end
      end
    end
  endfunction

  wire start = ld_start && !active_reg && !abort_req;
  wire issue_more = active_reg && (iss_cnt_reg != total_reg);
  wire take = tbl_take && issue_more;
  // Segment of the read being taken: the image index's low bits
  wire [SEG_W-1:0] iss_seg = iss_cnt_reg[SEG_W-1:0];
  wire rgn_end = take && (iss_seg == SEG_LAST);

  // Delay line of granted reads: valid and table word address
  reg [DL-1:0] dl_valid_reg;
  reg [TADDR_W-1:0] dl_taddr_reg[0:DL-1];
  reg [CNT_W-1:0] dl_idx_reg[0:DL-1];
  // Table word and image index of the read held in the request register
  reg [TADDR_W-1:0] req_taddr_reg;
  reg [CNT_W-1:0] req_idx_reg;
  wire hit = dl_valid_reg[DL-1] && rsp_valid && active_reg && !abort_req;
  wire last_hit = hit && (rsp_cnt_reg + CNT_ONE == total_reg);

  always @* begin
    active_next = active_reg;
    iss_cnt_next = iss_cnt_reg + {{(CNT_W - 1) {1'b0}}, take};
    rsp_cnt_next = rsp_cnt_reg + {{(CNT_W - 1) {1'b0}}, hit};
    iss_rgn_next = iss_rgn_reg;
    rem_next = rem_reg;
    if (rgn_end) begin
      iss_rgn_next = lowest(rem_reg);
      rem_next = rem_reg & (rem_reg - RGN_ONE);
    end
    if (start) begin
      active_next = 1'b1;
      iss_cnt_next = {CNT_W{1'b0}};
      rsp_cnt_next = {CNT_W{1'b0}};
      iss_rgn_next = lowest(ld_regions);
      rem_next = ld_regions & (ld_regions - RGN_ONE);
    end
    if (last_hit) begin
      active_next = 1'b0;
    end
    if (abort_req) begin
      active_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b0;
      iss_cnt_reg <= {CNT_W{1'b0}};
      rsp_cnt_reg <= {CNT_W{1'b0}};
      iss_rgn_reg <= {RIDX_W{1'b0}};
      rem_reg <= {NREG{1'b0}};
    end else begin
      active_reg <= active_next;
      iss_cnt_reg <= iss_cnt_next;
      rsp_cnt_reg <= rsp_cnt_next;
      iss_rgn_reg <= iss_rgn_next;
      rem_reg <= rem_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      regions_reg <= ld_regions;
      base_reg <= ld_word;
      total_reg <= words_of(ld_regions);
    end
  end

  always @(posedge clk) begin
    if (take) begin
      req_taddr_reg <= {iss_rgn_reg, iss_seg};
      req_idx_reg <= iss_cnt_reg;
    end
  end

  assign tbl_valid = issue_more && !abort_req;
  // Image addresses wrap modulo the scratchpad size (word address width).
  assign tbl_addr = base_reg + {{(WADDR_W - CNT_W) {1'b0}}, iss_cnt_reg};
  assign ld_busy = active_reg || fin_reg || ld_done;

  // -------------------------------------------------------------------------
  // Delay line: a read granted in cycle t is answered in t + NH_SPAD_RD_LAT.
  // It is not cleared by abort, so responses still due are recognized and
  // ignored.
  // -------------------------------------------------------------------------
  integer d;
  always @(posedge clk) begin
    if (rst) begin
      dl_valid_reg <= {DL{1'b0}};
    end else begin
      dl_valid_reg <= {dl_valid_reg[DL-2:0], tbl_grant};
    end
  end

  always @(posedge clk) begin
    if (tbl_grant) begin
      dl_taddr_reg[0] <= req_taddr_reg;
      dl_idx_reg[0] <= req_idx_reg;
    end
    for (d = 1; d < DL; d = d + 1) begin
      if (dl_valid_reg[d-1]) begin
        dl_taddr_reg[d] <= dl_taddr_reg[d-1];
        dl_idx_reg[d] <= dl_idx_reg[d-1];
      end
    end
  end

  assign rd_pending = |dl_valid_reg;
  assign dl_last_valid = dl_valid_reg[DL-1];

  // -------------------------------------------------------------------------
  // Response register and RAM write
  // -------------------------------------------------------------------------
  reg wr_valid_reg;
  reg [TADDR_W-1:0] wr_taddr_reg;
  reg [WORD_W-1:0] wr_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= hit;
    end
  end

  always @(posedge clk) begin
    if (hit) begin
      wr_taddr_reg <= dl_taddr_reg[DL-1];
      wr_data_reg <= rsp_rdata;
    end
  end

  // -------------------------------------------------------------------------
  // Read port. A read is refused from the cycle a load starts until its
  // completion and while a RAM write is due (a write after an abort), so
  // the one-port RAM never sees both and a read never returns a word of a
  // load in progress.
  // -------------------------------------------------------------------------
  wire ram_wr = wr_valid_reg && !abort_req;
  wire rd_fire = ft_rd_valid && ft_rd_ready;
  wire [WORD_W-1:0] ram_rdata;
  reg rd_ram_reg;
  reg rd_out_reg;
  reg [WORD_W-1:0] rd_data_reg;

  assign ft_rd_ready = !(ld_start || ld_busy || wr_valid_reg);

  nh_ram_sp #(
      .WORDS(`NH_FTAB_WORDS),
      .W    (WORD_W)
  ) u_ram (
      .clk  (clk),
      .rst  (rst),
      .ce   (ram_wr || rd_fire),
      .we   (ram_wr),
      .addr (ram_wr ? wr_taddr_reg : ft_rd_addr),
      .wdata(wr_data_reg),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      rd_ram_reg <= 1'b0;
      rd_out_reg <= 1'b0;
    end else begin
      rd_ram_reg <= rd_fire;
      rd_out_reg <= rd_ram_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_ram_reg) begin
      rd_data_reg <= ram_rdata;
    end
  end

  assign ft_rd_rvalid = rd_out_reg;
  assign ft_rd_data = rd_data_reg;

  // -------------------------------------------------------------------------
  // Poison, completion and loaded bits
  // -------------------------------------------------------------------------
  wire pois_hit = hit && rsp_poison;

  always @* begin
    poison_next = poison_reg;
    if (start) begin
      poison_next = 1'b0;
    end else if (pois_hit) begin
      poison_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      poison_reg <= 1'b0;
    end else begin
      poison_reg <= poison_next;
    end
  end

  // Byte address of the first poisoned image word
  always @(posedge clk) begin
    if (pois_hit && !poison_reg) begin
      ld_pois_addr <= {base_reg + {{(WADDR_W - CNT_W) {1'b0}}, dl_idx_reg[DL-1]}, 3'b000};
    end
  end

  // A load clears its regions' bits when it starts and sets them at the
  // edge that commits the last RAM write, when nothing was poisoned.
  always @* begin
    loaded_next = loaded_reg;
    if (start) begin
      loaded_next = loaded_reg & ~ld_regions;
    end else if (fin_reg && !poison_reg && !abort_req) begin
      loaded_next = loaded_reg | regions_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      loaded_reg <= {NREG{1'b0}};
      fin_reg <= 1'b0;
      ld_done <= 1'b0;
      ld_poison <= 1'b0;
    end else begin
      loaded_reg <= loaded_next;
      fin_reg <= last_hit;
      ld_done <= fin_reg && !abort_req;
      ld_poison <= fin_reg && poison_reg;
    end
  end

  assign loaded = loaded_reg;
  // A load dropped by the abort: ld_busy with abort_req holds only in the
  // abort's first cycle (active_reg, fin_reg and ld_done are low after it),
  // and that cycle drops the load's completion (ld_done is not taken under
  // abort, nor is a response, so poison_reg names responses before it).
  assign ld_ab_poison = abort_req && ld_busy && poison_reg;

endmodule

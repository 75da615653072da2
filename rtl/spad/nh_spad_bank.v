// nh_spad_bank: one scratchpad bank: RAM of ROWS 72-bit code words, access
// pipeline, SECDED, read-modify-write, forwarding and error injection.
// Stages after the grant cycle t: S1 (t+1) request register drives the RAM
// (read, or encode and write of a full write); S2 (t+2) RAM output captured;
// S3 (t+3) decode, correction, forwarding and byte merge; S4 (t+4) result
// register: read data to the response router, ECC event, and the write-back
// of a partial write (encode, write RAM) or of a scrub-corrected word; S5
// (t+5) keeps the S4 result one more cycle for forwarding.
// RAM port schedule: S1 owns the port; an S4 write-back of a partial write
// is reserved by port_busy (no grant while S3 holds a partial write); a
// scrub write-back takes the port only if S1 is empty, else it is dropped
// and reported as scrub_retry. Init writes the zero code word at init_row.
// Forwarding: S3 takes the newest older write to its row still missing
// from its RAM read: S4 (granted t-1), else S5 (granted t-2); a full write
// there was seen by the RAM read, so it stops the search. An S4 write-back
// is cancelled if a younger full write to its row is in S2 or S3.
// Latency: read data in S4, at t+4. Handshakes: none; gnt_* is taken every
// cycle, port_busy and read_busy are registered state for the arbiter.
`include "nh_defs.vh"

module nh_spad_bank #(
    parameter integer ROWS  = 4096,
    parameter integer LANES = 15
) (
    // Clock and reset
    input  wire                       clk,
    input  wire                       rst,
    // Zero sweep after reset
    input  wire                       init_active,
    input  wire [   $clog2(ROWS)-1:0] init_row,
    // Granted access from the arbiter, grant cycle
    input  wire                       gnt_valid,
    input  wire                       gnt_scrub,
    input  wire                       gnt_write,
    input  wire [`NH_SPAD_MASK_W-1:0] gnt_wmask,
    input  wire [   $clog2(ROWS)-1:0] gnt_row,
    input  wire [`NH_SPAD_WORD_W-1:0] gnt_wdata,
    input  wire [  $clog2(LANES)-1:0] gnt_lane,
    input  wire [                2:0] gnt_client,
    // Bank state for the arbiter
    output wire                       port_busy,
    output wire                       read_busy,
    // Error injection
    input  wire                       inj_armed,
    input  wire                       inj_sel,
    input  wire                       inj_bank_mode,
    input  wire [   $clog2(ROWS)-1:0] inj_row,
    input  wire [`NH_SPAD_CODE_W-1:0] inj_flip,
    output wire                       inj_used,
    // Read response, stage 4
    output wire                       rsp_valid,
    output wire [  $clog2(LANES)-1:0] rsp_lane,
    output wire [`NH_SPAD_WORD_W-1:0] rsp_data,
    output wire                       rsp_poison,
    // ECC event, stage 4
    output wire                       ev_valid,
    output wire                       ev_dbe,
    output wire [                2:0] ev_client,
    output wire [   $clog2(ROWS)-1:0] ev_row,
    // Scrub outcome, stage 4
    output wire                       scrub_done,
    output wire                       scrub_retry
);

  localparam integer ROW_W = $clog2(ROWS);
  localparam integer LANE_W = $clog2(LANES);
  localparam integer DATA_W = `NH_SPAD_WORD_W;
  localparam integer CODE_W = `NH_SPAD_CODE_W;
  localparam integer MASK_W = `NH_SPAD_MASK_W;
  localparam integer CLIENT_W = 3;
  // Access kinds carried down the pipeline.
  localparam integer KIND_W = 2;
  localparam [KIND_W-1:0] K_READ = 2'd0;  // read, response to the lane
  localparam [KIND_W-1:0] K_FULL = 2'd1;  // full write, RAM written in S1
  localparam [KIND_W-1:0] K_RMW = 2'd2;  // partial write, RAM written in S4
  localparam [KIND_W-1:0] K_SCRUB = 2'd3;  // scrub read, S4 write-back if corrected

  generate
    if (ROWS < 2 || (1 << ROW_W) != ROWS || LANES < 2) begin : g_check_params
      $fatal(1, "nh_spad_bank: ROWS must be a power of two >= 2 and LANES >= 2");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Grant classification
  // -------------------------------------------------------------------------
  reg [KIND_W-1:0] gnt_kind;

  always @* begin
    if (gnt_scrub) begin
      gnt_kind = K_SCRUB;
    end else if (!gnt_write) begin
      gnt_kind = K_READ;
    end else if (&gnt_wmask) begin
      gnt_kind = K_FULL;
    end else begin
      gnt_kind = K_RMW;
    end
  end

  // -------------------------------------------------------------------------
  // S1: crossbar request register, RAM access
  // -------------------------------------------------------------------------
  reg                s1_valid_reg;
  reg [  KIND_W-1:0] s1_kind_reg;
  reg [   ROW_W-1:0] s1_row_reg;
  reg [  DATA_W-1:0] s1_wdata_reg;
  reg [  MASK_W-1:0] s1_wmask_reg;
  reg [  LANE_W-1:0] s1_lane_reg;
  reg [CLIENT_W-1:0] s1_client_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= gnt_valid;
    end
  end

  always @(posedge clk) begin
    if (gnt_valid) begin
      s1_kind_reg   <= gnt_kind;
      s1_row_reg    <= gnt_row;
      s1_wdata_reg  <= gnt_wdata;
      s1_wmask_reg  <= gnt_wmask;
      s1_lane_reg   <= gnt_lane;
      s1_client_reg <= gnt_client;
    end
  end

  // -------------------------------------------------------------------------
  // S2: RAM output
  // -------------------------------------------------------------------------
  reg                s2_valid_reg;
  reg [  KIND_W-1:0] s2_kind_reg;
  reg [   ROW_W-1:0] s2_row_reg;
  reg [  DATA_W-1:0] s2_wdata_reg;
  reg [  MASK_W-1:0] s2_wmask_reg;
  reg [  LANE_W-1:0] s2_lane_reg;
  reg [CLIENT_W-1:0] s2_client_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_kind_reg   <= s1_kind_reg;
      s2_row_reg    <= s1_row_reg;
      s2_wdata_reg  <= s1_wdata_reg;
      s2_wmask_reg  <= s1_wmask_reg;
      s2_lane_reg   <= s1_lane_reg;
      s2_client_reg <= s1_client_reg;
    end
  end

  // -------------------------------------------------------------------------
  // S3: decode, forwarding, merge
  // -------------------------------------------------------------------------
  reg                s3_valid_reg;
  reg [  KIND_W-1:0] s3_kind_reg;
  reg [   ROW_W-1:0] s3_row_reg;
  reg [  DATA_W-1:0] s3_wdata_reg;
  reg [  MASK_W-1:0] s3_wmask_reg;
  reg [  LANE_W-1:0] s3_lane_reg;
  reg [CLIENT_W-1:0] s3_client_reg;
  reg [  CODE_W-1:0] s3_code_reg;
  wire [CODE_W-1:0] ram_rdata;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_kind_reg   <= s2_kind_reg;
      s3_row_reg    <= s2_row_reg;
      s3_wdata_reg  <= s2_wdata_reg;
      s3_wmask_reg  <= s2_wmask_reg;
      s3_lane_reg   <= s2_lane_reg;
      s3_client_reg <= s2_client_reg;
    end
  end

  // RAM output register: the decoder never works on the RAM output directly.
  always @(posedge clk) begin
    if (s2_valid_reg && s2_kind_reg != K_FULL) begin
      s3_code_reg <= ram_rdata;
    end
  end

  // Registers of S4 and S5 used by the forwarding search.
  reg                s4_valid_reg;
  reg [  KIND_W-1:0] s4_kind_reg;
  reg [   ROW_W-1:0] s4_row_reg;
  reg [  LANE_W-1:0] s4_lane_reg;
  reg [CLIENT_W-1:0] s4_client_reg;
  reg [  DATA_W-1:0] s4_data_reg;
  reg                s4_poison_reg;
  reg                s4_sbe_reg;
  reg                s5_valid_reg;
  reg [  KIND_W-1:0] s5_kind_reg;
  reg [   ROW_W-1:0] s5_row_reg;
  reg [  DATA_W-1:0] s5_data_reg;
  reg                s5_poison_reg;

  wire [DATA_W-1:0] dec_data;
  wire              dec_sbe;
  wire              dec_dbe;
  // The syndrome is a diagnostic output of the decoder; the scratchpad
  // reports the word address and error class only.
  wire [CODE_W-DATA_W-1:0] unused_dec_syndrome;

  nh_secded_dec u_dec (
      .code    (s3_code_reg),
      .data    (dec_data),
      .sbe     (dec_sbe),
      .dbe     (dec_dbe),
      .syndrome(unused_dec_syndrome)
  );

  // Forwarding search, newest first; reads are skipped. A partial-write or
  // scrub entry in S4 or S5 of the same row holds the newest value of the
  // word (its merged or corrected data, with its poison); a full write there
  // was already in the RAM when S3's RAM read happened, so the RAM data is
  // the newest.
  reg              fwd_hit;
  reg [DATA_W-1:0] fwd_data;
  reg              fwd_poison;
  wire             s4_same_row;
  wire             s5_same_row;

  assign s4_same_row = s4_valid_reg && (s4_kind_reg != K_READ) && (s4_row_reg == s3_row_reg);
  assign s5_same_row = s5_valid_reg && (s5_kind_reg != K_READ) && (s5_row_reg == s3_row_reg);

  always @* begin
    fwd_hit    = 1'b0;
    fwd_data   = s4_data_reg;
    fwd_poison = s4_poison_reg;
    if (s4_same_row) begin
      fwd_hit = (s4_kind_reg != K_FULL);
    end else if (s5_same_row) begin
      fwd_hit    = (s5_kind_reg != K_FULL);
      fwd_data   = s5_data_reg;
      fwd_poison = s5_poison_reg;
    end
  end

  // Base word, error class of the value delivered, byte merge of a partial
  // write. A forwarded value was checked by its own access; the stale RAM
  // word it replaces is not reported again.
  reg [DATA_W-1:0] base_data;
  reg              base_poison;
  reg              own_sbe;
  reg [DATA_W-1:0] merged_data;
  integer          byte_i;

  always @* begin
    base_data   = fwd_hit ? fwd_data : dec_data;
    base_poison = fwd_hit ? fwd_poison : dec_dbe;
    own_sbe     = !fwd_hit && dec_sbe;
  end

  always @* begin
    merged_data = base_data;
    for (byte_i = 0; byte_i < MASK_W; byte_i = byte_i + 1) begin
      if (s3_kind_reg == K_RMW && s3_wmask_reg[byte_i]) begin
        merged_data[byte_i*8+:8] = s3_wdata_reg[byte_i*8+:8];
      end
    end
  end

  // -------------------------------------------------------------------------
  // S4: result register; S5: one more cycle for forwarding
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_kind_reg   <= s3_kind_reg;
      s4_row_reg    <= s3_row_reg;
      s4_lane_reg   <= s3_lane_reg;
      s4_client_reg <= s3_client_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg && s3_kind_reg != K_FULL) begin
      s4_data_reg   <= merged_data;
      s4_poison_reg <= base_poison;
      s4_sbe_reg    <= own_sbe;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_kind_reg <= s4_kind_reg;
      s5_row_reg  <= s4_row_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg && s4_kind_reg != K_FULL) begin
      s5_data_reg   <= s4_data_reg;
      s5_poison_reg <= s4_poison_reg;
    end
  end

  // Write-back of S4. A younger full write to the same row in S3 or S2 has
  // written (or writes next cycle) the whole word, so the older merged word
  // must not land after it. Poisoned data is never written.
  wire wb_cancel;
  wire wb_candidate;
  wire s4_wb;

  assign wb_cancel = (s3_valid_reg && s3_kind_reg == K_FULL && s3_row_reg == s4_row_reg) ||
      (s2_valid_reg && s2_kind_reg == K_FULL && s2_row_reg == s4_row_reg);
  assign wb_candidate = s4_valid_reg && !s4_poison_reg && !wb_cancel &&
      ((s4_kind_reg == K_RMW) || (s4_kind_reg == K_SCRUB && s4_sbe_reg));
  assign s4_wb = wb_candidate && !s1_valid_reg;

  // -------------------------------------------------------------------------
  // RAM port: init sweep, S1 access, S4 write-back, in that order. The
  // arbiter keeps S1 empty under a partial-write write-back (port_busy).
  // -------------------------------------------------------------------------
  reg              ram_ce;
  reg              ram_we;
  reg [ROW_W-1:0]  ram_addr;
  reg [DATA_W-1:0] enc_data;
  wire [CODE_W-1:0] enc_code;
  wire [CODE_W-1:0] ram_wdata;

  // Address and data select on S1 occupancy only, so the write-back
  // decision (row compares of wb_cancel) reaches the enables, not the wide
  // encoder input.
  always @* begin
    ram_addr = s1_valid_reg ? s1_row_reg : s4_row_reg;
    enc_data = s1_valid_reg ? s1_wdata_reg : s4_data_reg;
    ram_ce   = s1_valid_reg || s4_wb;
    ram_we   = s1_valid_reg ? (s1_kind_reg == K_FULL) : s4_wb;
    if (init_active) begin
      ram_addr = init_row;
      enc_data = {DATA_W{1'b0}};
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
    end
  end

  nh_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  // Error injection on the first write to the selected word or bank.
  assign inj_used  = inj_armed && inj_sel && ram_we && !init_active &&
      (inj_bank_mode || ram_addr == inj_row);
  assign ram_wdata = enc_code ^ ({CODE_W{inj_used}} & inj_flip);

  nh_ram_sp #(
      .WORDS(ROWS),
      .W    (CODE_W)
  ) u_ram (
      .clk  (clk),
      .rst  (rst),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // -------------------------------------------------------------------------
  // Outputs
  // -------------------------------------------------------------------------
  wire scrub_lost_slot;

  // A corrected scrub word whose write-back slot went to a client access.
  assign scrub_lost_slot = s4_kind_reg == K_SCRUB && wb_candidate && s1_valid_reg;

  assign port_busy   = s3_valid_reg && (s3_kind_reg == K_RMW);
  assign read_busy   = s4_valid_reg && (s4_kind_reg != K_FULL) && (s4_poison_reg || s4_sbe_reg);
  assign rsp_valid   = s4_valid_reg && (s4_kind_reg == K_READ);
  assign rsp_lane    = s4_lane_reg;
  assign rsp_data    = s4_data_reg;
  assign rsp_poison  = s4_poison_reg;
  // A scrub word that is read again reports its error on the retry.
  assign ev_valid    = s4_valid_reg && (s4_kind_reg != K_FULL) &&
      (s4_poison_reg || (s4_sbe_reg && !scrub_lost_slot));
  assign ev_dbe      = s4_poison_reg;
  assign ev_client   = s4_client_reg;
  assign ev_row      = s4_row_reg;
  assign scrub_done  = s4_valid_reg && (s4_kind_reg == K_SCRUB);
  assign scrub_retry = scrub_lost_slot;

endmodule

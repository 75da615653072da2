// nh_spad: scratchpad of SPAD_KB KiB in SPAD_BANKS banks of 72-bit SECDED
// code words, with the client lanes of DMA, OPA, OPB, VEC and SEL.
// Lane order inside: DMA lanes, OPA, OPB, VEC, SEL (lane 0 = DMA lane 0).
// Word address a is in bank a[B-1:0] ^ a[2B-1:B], row a >> B. Per bank a
// priority-plus-round-robin arbiter grants one lane per cycle (nh_spad_arb);
// c_req_ready is that grant, combinational from the lane requests and
// registered bank state; the granted request is registered into the bank.
// A bank serves one access per cycle (a partial write takes its RAM port
// twice, see nh_spad_bank). After reset a zero sweep writes every word, then
// spad_init_done rises; no grant before. The scrubber uses idle bank
// cycles; corrected and uncorrectable errors leave as fault events
// (NH_FLT_SPAD_SBE / NH_FLT_SPAD_DBE) and ecc_sbe / ecc_dbe pulses.
// Latency: read data exactly NH_SPAD_RD_LAT = 5 cycles after the grant
// (bank request register, RAM output, decoder input register, result
// register, lane response register), so responses return in grant order.
// Handshakes: c_req_valid / c_req_ready per lane; responses have no
// back-pressure; all other outputs are registered.
`include "nh_defs.vh"

module nh_spad #(
    parameter integer SPAD_KB      = 512,
    parameter integer SPAD_BANKS   = 16,
    parameter integer DMA_LANES    = 4,
    parameter integer OPA_LANES    = 4,
    parameter integer OPB_LANES    = 2,
    parameter integer VEC_SP_LANES = 4
) (
    // Clock and reset
    input  wire clk,
    input  wire rst,
    // DMA client port
    input  wire [DMA_LANES-1:0] dma_req_valid,
    output wire [DMA_LANES-1:0] dma_req_ready,
    input  wire [DMA_LANES-1:0] dma_req_write,
    input  wire [DMA_LANES*$clog2(SPAD_KB*128)-1:0] dma_req_addr,
    input  wire [DMA_LANES*`NH_SPAD_WORD_W-1:0] dma_req_wdata,
    input  wire [DMA_LANES*`NH_SPAD_MASK_W-1:0] dma_req_wmask,
    output wire [DMA_LANES-1:0] dma_rsp_valid,
    output wire [DMA_LANES*`NH_SPAD_WORD_W-1:0] dma_rsp_rdata,
    output wire [DMA_LANES-1:0] dma_rsp_poison,
    // OPA client port
    input  wire [OPA_LANES-1:0] opa_req_valid,
    output wire [OPA_LANES-1:0] opa_req_ready,
    input  wire [OPA_LANES-1:0] opa_req_write,
    input  wire [OPA_LANES*$clog2(SPAD_KB*128)-1:0] opa_req_addr,
    input  wire [OPA_LANES*`NH_SPAD_WORD_W-1:0] opa_req_wdata,
    input  wire [OPA_LANES*`NH_SPAD_MASK_W-1:0] opa_req_wmask,
    output wire [OPA_LANES-1:0] opa_rsp_valid,
    output wire [OPA_LANES*`NH_SPAD_WORD_W-1:0] opa_rsp_rdata,
    output wire [OPA_LANES-1:0] opa_rsp_poison,
    // OPB client port
    input  wire [OPB_LANES-1:0] opb_req_valid,
    output wire [OPB_LANES-1:0] opb_req_ready,
    input  wire [OPB_LANES-1:0] opb_req_write,
    input  wire [OPB_LANES*$clog2(SPAD_KB*128)-1:0] opb_req_addr,
    input  wire [OPB_LANES*`NH_SPAD_WORD_W-1:0] opb_req_wdata,
    input  wire [OPB_LANES*`NH_SPAD_MASK_W-1:0] opb_req_wmask,
    output wire [OPB_LANES-1:0] opb_rsp_valid,
    output wire [OPB_LANES*`NH_SPAD_WORD_W-1:0] opb_rsp_rdata,
    output wire [OPB_LANES-1:0] opb_rsp_poison,
    // VEC client port
    input  wire [VEC_SP_LANES-1:0] vec_req_valid,
    output wire [VEC_SP_LANES-1:0] vec_req_ready,
    input  wire [VEC_SP_LANES-1:0] vec_req_write,
    input  wire [VEC_SP_LANES*$clog2(SPAD_KB*128)-1:0] vec_req_addr,
    input  wire [VEC_SP_LANES*`NH_SPAD_WORD_W-1:0] vec_req_wdata,
    input  wire [VEC_SP_LANES*`NH_SPAD_MASK_W-1:0] vec_req_wmask,
    output wire [VEC_SP_LANES-1:0] vec_rsp_valid,
    output wire [VEC_SP_LANES*`NH_SPAD_WORD_W-1:0] vec_rsp_rdata,
    output wire [VEC_SP_LANES-1:0] vec_rsp_poison,
    // SEL client port
    input  wire sel_req_valid,
    output wire sel_req_ready,
    input  wire sel_req_write,
    input  wire [$clog2(SPAD_KB*128)-1:0] sel_req_addr,
    input  wire [`NH_SPAD_WORD_W-1:0] sel_req_wdata,
    input  wire [`NH_SPAD_MASK_W-1:0] sel_req_wmask,
    output wire sel_rsp_valid,
    output wire [`NH_SPAD_WORD_W-1:0] sel_rsp_rdata,
    output wire sel_rsp_poison,
    // Scratchpad control
    input  wire scrub_en,
    input  wire [23:0] scrub_interval,
    input  wire inj_arm,
    input  wire inj_bank_mode,
    input  wire inj_double,
    input  wire [6:0] inj_bit0,
    input  wire [6:0] inj_bit1,
    input  wire [31:0] inj_addr,
    input  wire [11:0] spad_prio,
    // Running job (command processor): events carry its id
    input  wire job_active,
    input  wire [7:0] job_id,
    output wire inj_done,
    output wire ecc_sbe,
    output wire ecc_dbe,
    // Initialization
    output wire spad_init_done,
    // Fault event port
    output wire flt_valid,
    output wire [`NH_FLT_W-1:0] flt_src,
    output wire [7:0] flt_job,
    output wire flt_no_job,
    output wire [`NH_FLT_INFO_W-1:0] flt_info
);

  localparam integer SPAD_WORDS = SPAD_KB * 128;
  localparam integer WADDR_W = $clog2(SPAD_WORDS);
  localparam integer BANK_W = $clog2(SPAD_BANKS);
  localparam integer ROWS = SPAD_WORDS / SPAD_BANKS;
  localparam integer ROW_W = WADDR_W - BANK_W;
  localparam integer SEL_LANES = 1;
  localparam integer LANES = DMA_LANES + OPA_LANES + OPB_LANES + VEC_SP_LANES + SEL_LANES;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer DATA_W = `NH_SPAD_WORD_W;
  localparam integer CODE_W = `NH_SPAD_CODE_W;
  localparam integer MASK_W = `NH_SPAD_MASK_W;
  localparam integer CLIENT_W = 3;
  localparam integer PRIO_W = 2;
  // First lane of each client.
  localparam integer OPA_BASE = DMA_LANES;
  localparam integer OPB_BASE = OPA_BASE + OPA_LANES;
  localparam integer VEC_BASE = OPB_BASE + OPB_LANES;
  localparam integer SEL_BASE = VEC_BASE + VEC_SP_LANES;

  generate
    if (SPAD_KB < 1 || (1 << WADDR_W) != SPAD_WORDS || SPAD_BANKS < 2 ||
        (1 << BANK_W) != SPAD_BANKS || ROW_W < BANK_W || ROWS < 2 ||
        WADDR_W >= 32) begin : g_check_sizes
      $fatal(1, "nh_spad: SPAD_KB and SPAD_BANKS powers of two, ROWS >= SPAD_BANKS");
    end
    if (DMA_LANES < 1 || OPA_LANES < 1 || OPB_LANES < 1 || VEC_SP_LANES < 1) begin : g_check_lanes
      $fatal(1, "nh_spad: every client has at least one lane");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Lane vectors
  // -------------------------------------------------------------------------
  wire [        LANES-1:0] lane_valid;
  wire [        LANES-1:0] lane_ready;
  wire [        LANES-1:0] lane_write;
  wire [LANES*WADDR_W-1:0] lane_addr;
  wire [ LANES*DATA_W-1:0] lane_wdata;
  wire [ LANES*MASK_W-1:0] lane_wmask;
  wire [ LANES*PRIO_W-1:0] lane_prio;
  wire [LANES*CLIENT_W-1:0] lane_client;
  wire [        LANES-1:0] lane_rsp_valid;
  wire [ LANES*DATA_W-1:0] lane_rsp_rdata;
  wire [        LANES-1:0] lane_rsp_poison;

  assign lane_valid = {sel_req_valid, vec_req_valid, opb_req_valid, opa_req_valid, dma_req_valid};
  assign lane_write = {sel_req_write, vec_req_write, opb_req_write, opa_req_write, dma_req_write};
  assign lane_addr  = {sel_req_addr, vec_req_addr, opb_req_addr, opa_req_addr, dma_req_addr};
  assign lane_wdata = {sel_req_wdata, vec_req_wdata, opb_req_wdata, opa_req_wdata, dma_req_wdata};
  assign lane_wmask = {sel_req_wmask, vec_req_wmask, opb_req_wmask, opa_req_wmask, dma_req_wmask};

  // Client of each lane and its programmed priority (the scrubber's field
  // of spad_prio is not used: the scrubber takes idle cycles only).
  wire [PRIO_W-1:0] unused_scrub_prio;
  assign unused_scrub_prio = spad_prio[`NH_SC_SCRUB*PRIO_W+:PRIO_W];

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam [CLIENT_W-1:0] CLIENT = (l < OPA_BASE) ? `NH_SC_DMA :
          (l < OPB_BASE) ? `NH_SC_OPA : (l < VEC_BASE) ? `NH_SC_OPB :
          (l < SEL_BASE) ? `NH_SC_VEC : `NH_SC_SEL;
      assign lane_client[l*CLIENT_W+:CLIENT_W] = CLIENT;
      assign lane_prio[l*PRIO_W+:PRIO_W] = spad_prio[CLIENT*PRIO_W+:PRIO_W];
    end
  endgenerate

  assign dma_req_ready = lane_ready[0+:DMA_LANES];
  assign opa_req_ready = lane_ready[OPA_BASE+:OPA_LANES];
  assign opb_req_ready = lane_ready[OPB_BASE+:OPB_LANES];
  assign vec_req_ready = lane_ready[VEC_BASE+:VEC_SP_LANES];
  assign sel_req_ready = lane_ready[SEL_BASE];

  assign dma_rsp_valid  = lane_rsp_valid[0+:DMA_LANES];
  assign opa_rsp_valid  = lane_rsp_valid[OPA_BASE+:OPA_LANES];
  assign opb_rsp_valid  = lane_rsp_valid[OPB_BASE+:OPB_LANES];
  assign vec_rsp_valid  = lane_rsp_valid[VEC_BASE+:VEC_SP_LANES];
  assign sel_rsp_valid  = lane_rsp_valid[SEL_BASE];
  assign dma_rsp_rdata  = lane_rsp_rdata[0+:DMA_LANES*DATA_W];
  assign opa_rsp_rdata  = lane_rsp_rdata[OPA_BASE*DATA_W+:OPA_LANES*DATA_W];
  assign opb_rsp_rdata  = lane_rsp_rdata[OPB_BASE*DATA_W+:OPB_LANES*DATA_W];
  assign vec_rsp_rdata  = lane_rsp_rdata[VEC_BASE*DATA_W+:VEC_SP_LANES*DATA_W];
  assign sel_rsp_rdata  = lane_rsp_rdata[SEL_BASE*DATA_W+:DATA_W];
  assign dma_rsp_poison = lane_rsp_poison[0+:DMA_LANES];
  assign opa_rsp_poison = lane_rsp_poison[OPA_BASE+:OPA_LANES];
  assign opb_rsp_poison = lane_rsp_poison[OPB_BASE+:OPB_LANES];
  assign vec_rsp_poison = lane_rsp_poison[VEC_BASE+:VEC_SP_LANES];
  assign sel_rsp_poison = lane_rsp_poison[SEL_BASE];

  // -------------------------------------------------------------------------
  // Zero sweep, scrubber, injection control
  // -------------------------------------------------------------------------
  wire             init_active;
  wire [ROW_W-1:0] init_row;
  wire             init_done;
  wire             scrub_req;
  wire [BANK_W-1:0] scrub_bank;
  wire [ROW_W-1:0] scrub_row;
  wire             scrub_gnt;
  wire [SPAD_BANKS-1:0] bank_scrub_done;
  wire [SPAD_BANKS-1:0] bank_scrub_retry;
  wire             inj_armed;
  wire             inj_mode;
  wire [SPAD_BANKS-1:0] inj_sel;
  wire [ROW_W-1:0] inj_row;
  wire [CODE_W-1:0] inj_flip;
  wire [SPAD_BANKS-1:0] inj_used;

  nh_spad_init #(
      .ROWS(ROWS)
  ) u_init (
      .clk        (clk),
      .rst        (rst),
      .init_active(init_active),
      .init_row   (init_row),
      .init_done  (init_done)
  );

  assign spad_init_done = init_done;

  nh_spad_scrub #(
      .BANKS(SPAD_BANKS),
      .ROWS (ROWS)
  ) u_scrub (
      .clk           (clk),
      .rst           (rst),
      .init_done     (init_done),
      .scrub_en      (scrub_en),
      .scrub_interval(scrub_interval),
      .scrub_req     (scrub_req),
      .scrub_bank    (scrub_bank),
      .scrub_row     (scrub_row),
      .scrub_gnt     (scrub_gnt),
      .scrub_done    (|bank_scrub_done),
      .scrub_retry   (|bank_scrub_retry)
  );

  nh_spad_inj #(
      .BANKS  (SPAD_BANKS),
      .WADDR_W(WADDR_W)
  ) u_inj (
      .clk          (clk),
      .rst          (rst),
      .inj_arm      (inj_arm),
      .inj_bank_mode(inj_bank_mode),
      .inj_double   (inj_double),
      .inj_bit0     (inj_bit0),
      .inj_bit1     (inj_bit1),
      .inj_addr     (inj_addr),
      .inj_done     (inj_done),
      .armed        (inj_armed),
      .bank_mode    (inj_mode),
      .bank_sel     (inj_sel),
      .row          (inj_row),
      .flip         (inj_flip),
      .used         (inj_used)
  );

  // -------------------------------------------------------------------------
  // Request crossbar and arbitration
  // -------------------------------------------------------------------------
  wire [      SPAD_BANKS-1:0] port_busy;
  wire [      SPAD_BANKS-1:0] read_busy;
  wire [      SPAD_BANKS-1:0] bank_read_busy;
  wire [      SPAD_BANKS-1:0] evq_busy;
  wire [      SPAD_BANKS-1:0] gnt_valid;
  wire [      SPAD_BANKS-1:0] gnt_scrub;
  wire [      SPAD_BANKS-1:0] gnt_write;
  wire [SPAD_BANKS*MASK_W-1:0] gnt_wmask;
  wire [ SPAD_BANKS*ROW_W-1:0] gnt_row;
  wire [SPAD_BANKS*DATA_W-1:0] gnt_wdata;
  wire [SPAD_BANKS*LANE_W-1:0] gnt_lane;
  wire [SPAD_BANKS*CLIENT_W-1:0] gnt_client;

  assign read_busy = bank_read_busy | evq_busy;

  nh_spad_arb #(
      .BANKS  (SPAD_BANKS),
      .LANES  (LANES),
      .WADDR_W(WADDR_W)
  ) u_arb (
      .clk        (clk),
      .rst        (rst),
      .init_done  (init_done),
      .lane_valid (lane_valid),
      .lane_ready (lane_ready),
      .lane_write (lane_write),
      .lane_addr  (lane_addr),
      .lane_wdata (lane_wdata),
      .lane_wmask (lane_wmask),
      .lane_prio  (lane_prio),
      .lane_client(lane_client),
      .scrub_req  (scrub_req),
      .scrub_bank (scrub_bank),
      .scrub_row  (scrub_row),
      .scrub_gnt  (scrub_gnt),
      .port_busy  (port_busy),
      .read_busy  (read_busy),
      .gnt_valid  (gnt_valid),
      .gnt_scrub  (gnt_scrub),
      .gnt_write  (gnt_write),
      .gnt_wmask  (gnt_wmask),
      .gnt_row    (gnt_row),
      .gnt_wdata  (gnt_wdata),
      .gnt_lane   (gnt_lane),
      .gnt_client (gnt_client)
  );

  // -------------------------------------------------------------------------
  // Banks
  // -------------------------------------------------------------------------
  wire [      SPAD_BANKS-1:0] bank_rsp_valid;
  wire [SPAD_BANKS*LANE_W-1:0] bank_rsp_lane;
  wire [SPAD_BANKS*DATA_W-1:0] bank_rsp_data;
  wire [      SPAD_BANKS-1:0] bank_rsp_poison;
  wire [      SPAD_BANKS-1:0] bank_ev_valid;
  wire [      SPAD_BANKS-1:0] bank_ev_dbe;
  wire [SPAD_BANKS*CLIENT_W-1:0] bank_ev_client;
  wire [ SPAD_BANKS*ROW_W-1:0] bank_ev_row;

  genvar b;
  generate
    for (b = 0; b < SPAD_BANKS; b = b + 1) begin : g_bank
      nh_spad_bank #(
          .ROWS (ROWS),
          .LANES(LANES)
      ) u_bank (
          .clk          (clk),
          .rst          (rst),
          .init_active  (init_active),
          .init_row     (init_row),
          .gnt_valid    (gnt_valid[b]),
          .gnt_scrub    (gnt_scrub[b]),
          .gnt_write    (gnt_write[b]),
          .gnt_wmask    (gnt_wmask[b*MASK_W+:MASK_W]),
          .gnt_row      (gnt_row[b*ROW_W+:ROW_W]),
          .gnt_wdata    (gnt_wdata[b*DATA_W+:DATA_W]),
          .gnt_lane     (gnt_lane[b*LANE_W+:LANE_W]),
          .gnt_client   (gnt_client[b*CLIENT_W+:CLIENT_W]),
          .port_busy    (port_busy[b]),
          .read_busy    (bank_read_busy[b]),
          .inj_armed    (inj_armed),
          .inj_sel      (inj_sel[b]),
          .inj_bank_mode(inj_mode),
          .inj_row      (inj_row),
          .inj_flip     (inj_flip),
          .inj_used     (inj_used[b]),
          .rsp_valid    (bank_rsp_valid[b]),
          .rsp_lane     (bank_rsp_lane[b*LANE_W+:LANE_W]),
          .rsp_data     (bank_rsp_data[b*DATA_W+:DATA_W]),
          .rsp_poison   (bank_rsp_poison[b]),
          .ev_valid     (bank_ev_valid[b]),
          .ev_dbe       (bank_ev_dbe[b]),
          .ev_client    (bank_ev_client[b*CLIENT_W+:CLIENT_W]),
          .ev_row       (bank_ev_row[b*ROW_W+:ROW_W]),
          .scrub_done   (bank_scrub_done[b]),
          .scrub_retry  (bank_scrub_retry[b])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Response crossbar and fault events
  // -------------------------------------------------------------------------
  nh_spad_rsp #(
      .BANKS(SPAD_BANKS),
      .LANES(LANES)
  ) u_rsp (
      .clk            (clk),
      .rst            (rst),
      .bank_rsp_valid (bank_rsp_valid),
      .bank_rsp_lane  (bank_rsp_lane),
      .bank_rsp_data  (bank_rsp_data),
      .bank_rsp_poison(bank_rsp_poison),
      .rsp_valid      (lane_rsp_valid),
      .rsp_rdata      (lane_rsp_rdata),
      .rsp_poison     (lane_rsp_poison)
  );

  nh_spad_evt #(
      .BANKS  (SPAD_BANKS),
      .WADDR_W(WADDR_W)
  ) u_evt (
      .clk           (clk),
      .rst           (rst),
      .bank_ev_valid (bank_ev_valid),
      .bank_ev_dbe   (bank_ev_dbe),
      .bank_ev_client(bank_ev_client),
      .bank_ev_row   (bank_ev_row),
      .evq_busy      (evq_busy),
      .flt_valid     (flt_valid),
      .flt_src       (flt_src),
      .flt_info      (flt_info),
      .ecc_sbe       (ecc_sbe),
      .ecc_dbe       (ecc_dbe)
  );

  // One job runs at a time, so an event raised while a job is active names
  // that job. The job is registered here (the port's outputs are registers)
  // and sampled one cycle before the event leaves the event queue, a few
  // cycles after the access that found the error; an event of the last
  // accesses of an aborted job can therefore come out after the job ended
  // and is then marked as raised outside a job. Scrubber events during a job
  // name the job too.
  reg [7:0] flt_job_reg;
  reg       flt_no_job_reg;

  always @(posedge clk) begin
    if (rst) begin
      flt_job_reg    <= 8'd0;
      flt_no_job_reg <= 1'b1;
    end else begin
      flt_job_reg    <= job_active ? job_id : 8'd0;
      flt_no_job_reg <= ~job_active;
    end
  end

  assign flt_job    = flt_job_reg;
  assign flt_no_job = flt_no_job_reg;

endmodule

// nh_fault_mgr: fault manager. Takes FLT_PORTS fault event ports (packed
// vectors) and the events of nh_watchdog; keeps per-source sticky status
// (W1C), the interrupt mask, 2-bit severities, saturating 16-bit counters
// and the first-error capture, and owns the registers 0x100..0x1FC and
// WDOG_LIMIT (0x200) through a register sub-port of nh_regfile.
// Pipeline: input registers (stage 1; the watchdog port is already a
// register), per-source decode (stage 2), state update and output pulse
// registers (stage 3). Severity 3 acts as fatal. Events of several ports in
// one cycle all count and all set status; the capture takes the lowest port
// index, the watchdog port last. The CTRL watchdog (the command processor)
// takes every engine's progress pulse as progress.
// Latency: event on a port in cycle t, status, counters, capture and the
// flt_abort / flt_irq pulses in cycle t+3; flt_fatal rises in t+3 and holds
// until reset. Watchdog: count at the limit in cycle t, flt_irq in t+4.
// Handshakes: event ports are pulses, accepted every cycle; the register
// sub-port takes a one-cycle rg_valid, writes take effect at the end of
// that cycle, rg_rdata and rg_err are registered and valid the next cycle.
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_fault_mgr #(
    parameter integer FLT_PORTS = 5,
    parameter integer ENG_NUM   = `NH_ENG_NUM,
    parameter integer CTRL_ENG  = {28'd0, `NH_ENG_CTRL}
) (
    // Clock and reset
    input  wire                                clk,
    input  wire                                rst,
    // Fault event ports, port p at [p*width +: width]
    input  wire [                FLT_PORTS-1:0] flt_valid,
    input  wire [      FLT_PORTS*`NH_FLT_W-1:0] flt_src,
    input  wire [              FLT_PORTS*8-1:0] flt_job,
    input  wire [                FLT_PORTS-1:0] flt_no_job,
    input  wire [FLT_PORTS*`NH_FLT_INFO_W-1:0] flt_info,
    // Engine activity for the watchdogs; job id of the running job
    input  wire [                  ENG_NUM-1:0] eng_busy,
    input  wire [                  ENG_NUM-1:0] eng_progress,
    input  wire [                          7:0] cp_job_id,
    // Register sub-port from nh_regfile
    input  wire                                rg_valid,
    input  wire                                rg_write,
    input  wire [           `NH_REG_ADDR_W-1:0] rg_addr,
    input  wire [                         31:0] rg_wdata,
    input  wire [                          3:0] rg_wstrb,
    output wire [                         31:0] rg_rdata,
    output wire                                rg_err,
    // To the command processor and the register file
    output wire                                flt_abort,
    output wire                                flt_fatal,
    output wire                                flt_irq
);

  localparam integer NP = FLT_PORTS + 1;  // external ports and the watchdog
  localparam integer SW = `NH_FLT_W;
  localparam integer IW = `NH_FLT_INFO_W;
  // Job field of an event inside the fault manager: the no-job flag above
  // the 8-bit job id
  localparam integer JW = `NH_FLT_JOB_W;
  localparam integer NS = `NH_FLT_NUM;
  localparam integer INC_W = $clog2(NP + 1);
  localparam integer CNT_W = 16;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};
  localparam integer CAP_VALID_BIT = 31;
  localparam integer CLEAR_CAP_BIT = 0;
  // Severity codes 2 (fatal) and 3 (treated as fatal) have this bit set.
  localparam integer SEV_FATAL_BIT = 1;
  // Counter block: source n at FLT_COUNT0 + 4n, 4*NS bytes
  localparam integer CNT_SPAN_LOG2 = $clog2(4 * NS);

  generate
    if (FLT_PORTS < 1 || ENG_NUM < 1 || CTRL_ENG < 0 || CTRL_ENG >= ENG_NUM) begin : g_check_params
      $fatal(1, "nh_fault_mgr: FLT_PORTS, ENG_NUM >= 1 and CTRL_ENG in 0..ENG_NUM-1");
    end
  endgenerate

  integer p;
  integer s;

  // -------------------------------------------------------------------------
  // Stage 1: input registers of the external ports, and the watchdog
  // -------------------------------------------------------------------------
  reg  [FLT_PORTS-1:0]    in_valid_reg;
  reg  [FLT_PORTS*SW-1:0] in_src_reg;
  reg  [FLT_PORTS*JW-1:0] in_job_reg;
  reg  [FLT_PORTS*IW-1:0] in_info_reg;
  reg  [           31:0]  wdog_limit_reg;
  wire                    wd_valid;
  wire [         SW-1:0]  wd_src;
  wire [            7:0]  wd_job;
  wire [         IW-1:0]  wd_info;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= {FLT_PORTS{1'b0}};
    end else begin
      in_valid_reg <= flt_valid;
    end
  end

  // Payloads are datapath, loaded with their port's valid and qualified by
  // in_valid_reg.
  genvar gp;
  generate
    for (gp = 0; gp < FLT_PORTS; gp = gp + 1) begin : g_in_port
      always @(posedge clk) begin
        if (flt_valid[gp]) begin
          in_src_reg[gp*SW+:SW]  <= flt_src[gp*SW+:SW];
          in_job_reg[gp*JW+:JW]  <= {flt_no_job[gp], flt_job[gp*8+:8]};
          in_info_reg[gp*IW+:IW] <= flt_info[gp*IW+:IW];
        end
      end
    end
  endgenerate

  // Watchdog progress. The command processor's own pulse (an issue or a
  // retirement) is not its only progress: while it waits on a fence or a
  // semaphore, the engine it waits for moves data. So CTRL counts a stall
  // only in cycles with no progress pulse from any engine; a wait that
  // nothing will end (a semaphore no command signals) still expires.
  reg [ENG_NUM-1:0] wd_progress;

  always @* begin
    wd_progress           = eng_progress;
    wd_progress[CTRL_ENG] = |eng_progress;
  end

  nh_watchdog #(
      .ENG_NUM(ENG_NUM)
  ) u_watchdog (
      .clk     (clk),
      .rst     (rst),
      .busy    (eng_busy),
      .progress(wd_progress),
      .limit   (wdog_limit_reg),
      .job     (cp_job_id),
      .ev_valid(wd_valid),
      .ev_src  (wd_src),
      .ev_job  (wd_job),
      .ev_info (wd_info)
  );

  // All ports: external ports 0..FLT_PORTS-1, the watchdog at FLT_PORTS.
  wire [     NP-1:0] ev_valid;
  wire [  NP*SW-1:0] ev_src;
  wire [  NP*JW-1:0] ev_job;
  wire [  NP*IW-1:0] ev_info;

  assign ev_valid = {wd_valid, in_valid_reg};
  assign ev_src   = {wd_src, in_src_reg};
  assign ev_job   = {1'b0, wd_job, in_job_reg};
  assign ev_info  = {wd_info, in_info_reg};

  // -------------------------------------------------------------------------
  // Stage 2: per-source decode, severity and mask lookup, capture choice
  // -------------------------------------------------------------------------
  reg  [         NS-1:0] status_reg;
  reg  [         NS-1:0] mask_reg;
  reg  [       2*NS-1:0] sev_reg;

  reg  [         NS-1:0] hit;
  reg  [   NS*INC_W-1:0] inc;
  reg  [      INC_W-1:0] inc_acc;
  reg                    any_valid;
  reg                    any_abort;
  reg                    any_fatal;
  reg                    any_irq;
  reg  [         SW-1:0] first_src;
  reg  [         JW-1:0] first_job;
  reg  [         IW-1:0] first_info;
  reg  [`NH_SEV_W-1:0]   port_sev;

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      inc_acc = {INC_W{1'b0}};
      for (p = 0; p < NP; p = p + 1) begin
        if (ev_valid[p] && ev_src[p*SW+:SW] == s[SW-1:0]) begin
          inc_acc = inc_acc + 1'b1;
        end
      end
      inc[s*INC_W+:INC_W] = inc_acc;
      hit[s]              = (inc_acc != {INC_W{1'b0}});
    end
  end

  always @* begin
    any_valid = 1'b0;
    any_abort = 1'b0;
    any_fatal = 1'b0;
    any_irq   = 1'b0;
    port_sev  = `NH_SEV_LOG;
    for (p = 0; p < NP; p = p + 1) begin
      port_sev = sev_reg[ev_src[p*SW+:SW]*`NH_SEV_W+:`NH_SEV_W];
      if (ev_valid[p]) begin
        any_valid = 1'b1;
        if (port_sev != `NH_SEV_LOG) begin
          any_abort = 1'b1;
        end
        if (port_sev[SEV_FATAL_BIT]) begin
          any_fatal = 1'b1;
        end
        if (mask_reg[ev_src[p*SW+:SW]]) begin
          any_irq = 1'b1;
        end
      end
    end
  end

  // Lowest valid port: the descending loop leaves the lowest one.
  always @* begin
    first_src  = {SW{1'b0}};
    first_job  = {JW{1'b0}};
    first_info = {IW{1'b0}};
    for (p = NP - 1; p >= 0; p = p - 1) begin
      if (ev_valid[p]) begin
        first_src  = ev_src[p*SW+:SW];
        first_job  = ev_job[p*JW+:JW];
        first_info = ev_info[p*IW+:IW];
      end
    end
  end

  reg                  st2_valid_reg;
  reg  [       NS-1:0] st2_hit_reg;
  reg  [ NS*INC_W-1:0] st2_inc_reg;
  reg                  st2_abort_reg;
  reg                  st2_fatal_reg;
  reg                  st2_irq_reg;
  reg  [       SW-1:0] st2_src_reg;
  reg  [       JW-1:0] st2_job_reg;
  reg  [       IW-1:0] st2_info_reg;

  always @(posedge clk) begin
    if (rst) begin
      st2_valid_reg <= 1'b0;
      st2_hit_reg   <= {NS{1'b0}};
      st2_inc_reg   <= {(NS * INC_W) {1'b0}};
      st2_abort_reg <= 1'b0;
      st2_fatal_reg <= 1'b0;
      st2_irq_reg   <= 1'b0;
    end else begin
      st2_valid_reg <= any_valid;
      st2_hit_reg   <= hit;
      st2_inc_reg   <= inc;
      st2_abort_reg <= any_abort;
      st2_fatal_reg <= any_fatal;
      st2_irq_reg   <= any_irq;
    end
  end

  always @(posedge clk) begin
    if (any_valid) begin
      st2_src_reg  <= first_src;
      st2_job_reg  <= first_job;
      st2_info_reg <= first_info;
    end
  end

  // -------------------------------------------------------------------------
  // Register writes (sub-port) and stage 3 state update
  // -------------------------------------------------------------------------
  wire [31:0] wmask;
  wire [`NH_REG_ADDR_W-1:0] rg_word_addr;
  wire        unused_rg_addr_lsb;
  wire        wr;
  wire        wr_status;
  wire        wr_mask;
  wire        wr_sev0;
  wire        wr_sev1;
  wire        wr_clear;
  wire        wr_wdog;
  wire [31:0] wr_bits;

  assign wmask   = {{8{rg_wstrb[3]}}, {8{rg_wstrb[2]}}, {8{rg_wstrb[1]}}, {8{rg_wstrb[0]}}};
  assign wr      = rg_valid & rg_write;
  // Bits 1:0 of the byte offset are ignored.
  assign rg_word_addr       = {rg_addr[`NH_REG_ADDR_W-1:2], 2'b00};
  assign unused_rg_addr_lsb = ^rg_addr[1:0];
  assign wr_bits = rg_wdata & wmask;
  assign wr_status = wr && (rg_word_addr == `NH_REG_FLT_STATUS);
  assign wr_mask   = wr && (rg_word_addr == `NH_REG_FLT_MASK);
  assign wr_sev0   = wr && (rg_word_addr == `NH_REG_FLT_SEV0);
  assign wr_sev1   = wr && (rg_word_addr == `NH_REG_FLT_SEV1);
  assign wr_clear  = wr && (rg_word_addr == `NH_REG_FLT_CLEAR);
  assign wr_wdog   = wr && (rg_word_addr == `NH_REG_WDOG_LIMIT);

  reg  [         NS-1:0] status_next;
  reg  [         NS-1:0] mask_next;
  reg  [       2*NS-1:0] sev_next;
  reg  [           31:0] wdog_limit_next;
  reg                    cap_valid_reg;
  reg                    cap_valid_next;
  reg                    cap_load;
  reg  [         SW-1:0] cap_src_reg;
  reg  [         JW-1:0] cap_job_reg;
  reg  [         IW-1:0] cap_info_reg;
  reg  [      CNT_W-1:0] cnt_reg      [0:NS-1];
  reg  [      CNT_W-1:0] cnt_next     [0:NS-1];
  reg  [        CNT_W:0] cnt_sum;
  reg                    abort_reg;
  reg                    fatal_reg;
  reg                    irq_reg;

  // A new event sets status in the same cycle as a W1C: the set wins.
  always @* begin
    status_next = status_reg;
    if (wr_status) begin
      status_next = status_next & ~wr_bits;
    end
    status_next = status_next | st2_hit_reg;
  end

  always @* begin
    mask_next = mask_reg;
    if (wr_mask) begin
      mask_next = (mask_reg & ~wmask) | wr_bits;
    end
  end

  always @* begin
    sev_next = sev_reg;
    if (wr_sev0) begin
      sev_next[31:0] = (sev_reg[31:0] & ~wmask) | wr_bits;
    end
    if (wr_sev1) begin
      sev_next[63:32] = (sev_reg[63:32] & ~wmask) | wr_bits;
    end
  end

  always @* begin
    wdog_limit_next = wdog_limit_reg;
    if (wr_wdog) begin
      wdog_limit_next = (wdog_limit_reg & ~wmask) | wr_bits;
    end
  end

  // FLT_CLEAR empties the capture first, so an event of the same cycle is
  // captured and not lost.
  always @* begin
    cap_valid_next = cap_valid_reg;
    if (wr_clear && wr_bits[CLEAR_CAP_BIT]) begin
      cap_valid_next = 1'b0;
    end
    cap_load = st2_valid_reg && !cap_valid_next;
    if (cap_load) begin
      cap_valid_next = 1'b1;
    end
  end

  always @* begin
    for (s = 0; s < NS; s = s + 1) begin
      cnt_sum = {1'b0, cnt_reg[s]} + {{(CNT_W + 1 - INC_W) {1'b0}}, st2_inc_reg[s*INC_W+:INC_W]};
      cnt_next[s] = cnt_sum[CNT_W] ? CNT_MAX : cnt_sum[CNT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      status_reg     <= {NS{1'b0}};
      mask_reg       <= {NS{1'b1}};
      sev_reg        <= {`NH_SEV1_RESET, `NH_SEV0_RESET};
      wdog_limit_reg <= 32'd0;
      cap_valid_reg  <= 1'b0;
      abort_reg      <= 1'b0;
      fatal_reg      <= 1'b0;
      irq_reg        <= 1'b0;
    end else begin
      status_reg     <= status_next;
      mask_reg       <= mask_next;
      sev_reg        <= sev_next;
      wdog_limit_reg <= wdog_limit_next;
      cap_valid_reg  <= cap_valid_next;
      abort_reg      <= st2_abort_reg;
      fatal_reg      <= fatal_reg | st2_fatal_reg;
      irq_reg        <= st2_irq_reg;
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < NS; s = s + 1) begin
      if (rst) begin
        cnt_reg[s] <= {CNT_W{1'b0}};
      end else begin
        cnt_reg[s] <= cnt_next[s];
      end
    end
  end

  // The capture fields are software-visible with a reset value of zero, so
  // they are reset as well as loaded.
  always @(posedge clk) begin
    if (rst) begin
      cap_src_reg  <= {SW{1'b0}};
      cap_job_reg  <= {JW{1'b0}};
      cap_info_reg <= {IW{1'b0}};
    end else if (cap_load) begin
      cap_src_reg  <= st2_src_reg;
      cap_job_reg  <= st2_job_reg;
      cap_info_reg <= st2_info_reg;
    end
  end

  // -------------------------------------------------------------------------
  // Register reads: registered, valid the cycle after rg_valid
  // -------------------------------------------------------------------------
  reg  [               31:0] rd_data;
  reg                        rd_err;
  reg  [               31:0] rd_data_reg;
  reg                        rd_err_reg;
  wire [`NH_REG_ADDR_W-1:0]  cnt_off;
  wire                       in_cnt;

  // Bits 1:0 of the offset are zero; only the word index is used.
  wire unused_cnt_off_lsb;
  assign unused_cnt_off_lsb = ^cnt_off[1:0];
  assign cnt_off = rg_word_addr - `NH_REG_FLT_COUNT0;
  assign in_cnt  = (rg_word_addr >= `NH_REG_FLT_COUNT0) &&
      (cnt_off[`NH_REG_ADDR_W-1:CNT_SPAN_LOG2] == {(`NH_REG_ADDR_W - CNT_SPAN_LOG2) {1'b0}});

  always @* begin
    rd_data = 32'd0;
    rd_err  = 1'b0;
    if (in_cnt) begin
      rd_data[CNT_W-1:0] = cnt_reg[cnt_off[CNT_SPAN_LOG2-1:2]];
    end else begin
      case (rg_word_addr)
        `NH_REG_FLT_STATUS:    rd_data = status_reg;
        `NH_REG_FLT_MASK:      rd_data = mask_reg;
        `NH_REG_FLT_SEV0:      rd_data = sev_reg[31:0];
        `NH_REG_FLT_SEV1:      rd_data = sev_reg[63:32];
        `NH_REG_FLT_FIRST_SRC: begin
          rd_data[CAP_VALID_BIT] = cap_valid_reg;
          rd_data[SW-1:0]        = cap_src_reg;
        end
        `NH_REG_FLT_FIRST_JOB: rd_data[JW-1:0] = cap_job_reg;
        `NH_REG_FLT_FIRST_LO:  rd_data = cap_info_reg[31:0];
        `NH_REG_FLT_FIRST_HI:  rd_data[IW-33:0] = cap_info_reg[IW-1:32];
        `NH_REG_FLT_CLEAR:     rd_data = 32'd0;
        `NH_REG_WDOG_LIMIT:    rd_data = wdog_limit_reg;
        default:               rd_err = 1'b1;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rg_valid) begin
      rd_data_reg <= rd_data;
      rd_err_reg  <= rd_err;
    end
  end

  assign rg_rdata  = rd_data_reg;
  assign rg_err    = rd_err_reg;
  assign flt_abort = abort_reg;
  assign flt_fatal = fatal_reg;
  assign flt_irq   = irq_reg;

endmodule

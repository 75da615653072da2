// nh_cp_fetch: ring state and descriptor fetch of the command processor.
// Holds per ring the fetch index, the consumer index and the halted flag.
// At a fetch boundary (after reset, an abort or a requeue, or a fetched
// JOB_END) it takes ring 0 if it is enabled, not halted and not empty, else
// ring 1; after a fetched JOB_BEGIN it stays on that ring. A fetch is one
// read burst of up to four descriptors, limited by the pending count, the
// ring end, the 4 KiB page and the free queue entries; one burst is
// outstanding at a time. Ring 0 priority at the job boundary: with no job
// active and ring 0 holding work, a ring 1 JOB_BEGIN is held (hold_r1);
// when it is the queue head (prefetched across the boundary) the queue is
// flushed and both rings are refetched from their consumer index (requeue),
// so that ring 0's job runs first.
// Latency: R beat (registered at the unit input) -> descriptor staging
// register -> queue write stage (wr_valid, speculative entry tail + k) ->
// commit one cycle after the last write (commit_valid, commit_ok). A burst
// with any RRESP other than OKAY is not committed: its entries are dropped
// and fetch_err holds the ring and the burst address until the abort flush.
// Descriptors after a JOB_END in the same burst are dropped and refetched.
// Handshakes: cp_rd_valid/cp_rd_ready (valid withdrawn only when an abort
// starts); R beats have no back-pressure.
`include "nh_defs.vh"
`include "nh_regs.vh"

module nh_cp_fetch #(
    parameter integer AXI_DATA_W = 256
) (
    // Clock and reset
    input  wire                      clk,
    input  wire                      rst,
    // Register file (registered at the unit input)
    input  wire                      ctrl_enable,
    input  wire                      spad_init_done,
    input  wire [  2*`NH_AXI_ADDR_W-1:0] ring_base,
    input  wire [              2*16-1:0] ring_size,
    input  wire [              2*16-1:0] ring_prod,
    input  wire [                   1:0] ring_enable,
    input  wire [                   1:0] ring_restart,
    output wire [              2*16-1:0] ring_cons,
    output wire [                 2*2-1:0] ring_state,
    // Job control
    input  wire                      hold,
    input  wire                      aborting,
    input  wire                      abort_start,
    input  wire                      flush,
    input  wire                      flush_ring_valid,
    input  wire                      flush_ring,
    // Ring 0 priority at the job boundary
    input  wire                      job_active,
    input  wire                      q_head_r1,
    output wire                      hold_r1,
    output wire                      requeue,
    // Queue status and retirement
    input  wire [                   4:0] q_room,
    input  wire                      retire_valid,
    input  wire                      retire_ring,
    // Queue write stage
    output wire                      wr_valid,
    output wire [                   1:0] wr_k,
    output wire [        `NH_DESC_W-1:0] wr_desc,
    output wire                      wr_ring,
    output wire [                  15:0] wr_idx,
    // The written descriptor is outside a job: taken at the job boundary and
    // neither a JOB_BEGIN that starts a job nor after one in its burst;
    // wr_jb_ok, from the decode of the written descriptor (same cycle): it is
    // a JOB_BEGIN without a static error, the only kind that starts a job
    output wire                      wr_outside,
    input  wire                      wr_jb_ok,
    output wire                      commit_valid,
    output wire                      commit_ok,
    output wire [                   2:0] commit_n,
    // Fetch error, held until the flush
    output wire                      fetch_err,
    output wire                      fetch_err_ring,
    output wire [    `NH_AXI_ADDR_W-1:0] fetch_err_addr,
    output wire                      rd_idle,
    output wire                      fetch_busy,
    // Memory port, read side (R beats registered at the unit input)
    output wire                      cp_rd_valid,
    input  wire                      cp_rd_ready,
    output wire [    `NH_AXI_ADDR_W-1:0] cp_rd_addr,
    output wire [                   7:0] cp_rd_len,
    input  wire                      rd_beat_valid,
    input  wire [        AXI_DATA_W-1:0] rd_beat_data,
    input  wire                      rd_beat_last,
    input  wire [                   1:0] rd_beat_resp
);

  localparam integer BPD = `NH_DESC_W / AXI_DATA_W;  // beats per descriptor
  localparam integer BPD_LOG = $clog2(BPD);
  localparam integer BEAT_W = (BPD > 1) ? BPD_LOG : 1;
  localparam [2:0] MAX_DESC = 3'd4;  // descriptors per burst
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer BEAT_LAST = BPD - 1;
  localparam [BEAT_W-1:0] BEAT_MAX = BEAT_LAST[BEAT_W-1:0];

  // Fetch states
  localparam [2:0] F_PICK = 3'd0;  // choose a ring
  localparam [2:0] F_CALC = 3'd1;  // pending count, ring end, address
  localparam [2:0] F_LEN = 3'd2;  // burst length
  localparam [2:0] F_REQ = 3'd3;  // cp_rd_valid until accepted
  localparam [2:0] F_DATA = 3'd4;  // R beats
  localparam [2:0] F_DONE = 3'd5;  // last beat seen, wait for the commit

  generate
    if (AXI_DATA_W != 64 && AXI_DATA_W != 128 && AXI_DATA_W != 256 && AXI_DATA_W != 512)
    begin : g_bad_width
      $fatal(1, "nh_cp_fetch: AXI_DATA_W must be 64, 128, 256 or 512");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------
  reg [2:0] st_reg;
  reg [2:0] st_next;
  reg ring_reg;
  reg ring_next;
  reg boundary_reg;
  reg boundary_next;
  reg [15:0] fidx_reg[0:1];
  reg [15:0] fidx_next[0:1];
  reg [15:0] cons_reg[0:1];
  reg [15:0] cons_next[0:1];
  reg [1:0] halted_reg;
  reg [1:0] halted_next;
  reg [1:0] rstate_reg[0:1];
  reg [1:0] rstate_next[0:1];
  reg err_reg;
  reg err_next;
  reg err_ring_reg;
  reg [AW-1:0] err_addr_reg;
  // Burst calculation (datapath)
  reg [15:0] pend_reg;
  reg [15:0] toend_reg;
  reg [AW-1:0] addr_reg;
  // Read request
  reg rd_valid_reg;
  reg rd_valid_next;
  reg [7:0] rd_len_reg;
  // Beat assembly
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_next;
  reg [1:0] k_reg;
  reg [1:0] k_next;
  reg err_acc_reg;
  reg err_acc_next;
  wire [`NH_DESC_W-1:0] stage_data;
  reg stage_vld_reg;
  reg stage_vld_next;
  reg [1:0] stage_k_reg;
  reg stage_last_reg;
  reg stage_err_reg;
  // Write stage
  reg drop_reg;
  reg drop_next;
  reg [2:0] wcnt_reg;
  reg [2:0] wcnt_next;
  reg je_seen_reg;
  reg je_seen_next;
  reg jb_seen_reg;
  reg jb_seen_next;
  // Commit stage
  reg cm_vld_reg;
  reg cm_vld_next;
  reg cm_ok_reg;
  reg cm_ok_next;
  reg cm_je_reg;
  reg cm_je_next;
  reg cm_jb_reg;
  reg cm_jb_next;
  reg [2:0] cm_n_reg;
  reg [2:0] cm_n_next;
  reg cm_discard_reg;
  reg cm_discard_next;

  // ---------------------------------------------------------------------
  // Ring selection
  // ---------------------------------------------------------------------
  wire [15:0] prod0 = ring_prod[15:0];
  wire [15:0] prod1 = ring_prod[31:16];
  wire [1:0] elig;
  assign elig[0] = ring_enable[0] & ~halted_reg[0] & (fidx_reg[0] != prod0);
  assign elig[1] = ring_enable[1] & ~halted_reg[1] & (fidx_reg[1] != prod1);
  // Ring 0 has work: descriptors between its consumer and producer index
  // (fetched or not). With no job active its job goes first (hold_r1); a
  // ring 1 JOB_BEGIN at the queue head that was prefetched across the job
  // boundary is flushed and refetched later (requeue), once the fetch is
  // idle. No new burst starts while a requeue waits.
  wire r0_work = ring_enable[0] & ~halted_reg[0] & (cons_reg[0] != prod0);
  wire r1_hold = ~job_active & r0_work;
  wire rq_want = r1_hold & q_head_r1 & ~aborting & ~err_reg;
  reg rq_reg;
  wire rq_go = rq_want & (st_reg == F_PICK) & ~flush & ~rq_reg;

  always @(posedge clk) begin
    if (rst) begin
      rq_reg <= 1'b0;
    end else begin
      rq_reg <= rq_go;
    end
  end

  wire can_fetch = ctrl_enable & spad_init_done & ~hold & ~aborting & ~err_reg &
      (q_room != 5'd0) & ~rq_want & ~rq_reg;
  wire pick_go = can_fetch & (boundary_reg ? (|elig) : elig[ring_reg]);
  wire pick_ring = boundary_reg ? ~elig[0] : ring_reg;

  // Selected ring's registers
  wire [15:0] sel_prod = ring_reg ? prod1 : prod0;
  wire [15:0] sel_size = ring_reg ? ring_size[31:16] : ring_size[15:0];
  wire [AW-1:0] sel_base = ring_reg ? ring_base[2*AW-1:AW] : ring_base[AW-1:0];
  wire [15:0] sel_fidx = fidx_reg[ring_reg];

  // F_CALC: pending descriptors (modulo the ring size), room to the ring
  // end, burst address.
  wire [16:0] diff = {1'b0, sel_prod} - {1'b0, sel_fidx};
  wire [15:0] pend_calc = diff[16] ? (diff[15:0] + sel_size) : diff[15:0];
  wire [15:0] toend_calc = sel_size - sel_fidx;
  wire [AW-1:0] addr_calc = sel_base + {{(AW - 22) {1'b0}}, sel_fidx, 6'b000000};

  always @(posedge clk) begin
    if (st_reg == F_CALC) begin
      pend_reg <= pend_calc;
      toend_reg <= toend_calc;
      addr_reg <= addr_calc;
    end
  end

  // F_LEN: burst length in descriptors, at most four
  wire [6:0] page_left = 7'd64 - {1'b0, addr_reg[11:6]};
  function automatic [2:0] sat4;
    input [15:0] v;
    begin
      sat4 = (v[15:2] != 14'd0) ? MAX_DESC : v[2:0];
    end
  endfunction
  wire [2:0] n_pend = sat4(pend_reg);
  wire [2:0] n_end = sat4(toend_reg);
  wire [2:0] n_page = sat4({9'd0, page_left});
  wire [2:0] n_room = sat4({11'd0, q_room});
  wire [2:0] n_a = (n_pend < n_end) ? n_pend : n_end;
  wire [2:0] n_b = (n_page < n_room) ? n_page : n_room;
  wire [2:0] n_calc = (n_a < n_b) ? n_a : n_b;
  wire [7:0] len_calc = ({5'd0, n_calc} << BPD_LOG) - 8'd1;

  always @(posedge clk) begin
    if (st_reg == F_LEN) begin
      rd_len_reg <= len_calc;
    end
  end

  // ---------------------------------------------------------------------
  // Fetch state machine
  // ---------------------------------------------------------------------
  wire beat_last_of_desc = (BPD == 1) ? 1'b1 : (beat_reg == BEAT_MAX);

  always @* begin
    st_next = st_reg;
    ring_next = ring_reg;
    rd_valid_next = rd_valid_reg;
    case (st_reg)
      F_PICK:
      if (pick_go) begin
        st_next = F_CALC;
        ring_next = pick_ring;
      end
      F_CALC: st_next = F_LEN;
      F_LEN: begin
        if (aborting || abort_start || n_calc == 3'd0) begin
          st_next = F_PICK;
        end else begin
          st_next = F_REQ;
          rd_valid_next = 1'b1;
        end
      end
      // An accepted request always waits for its beats, even when the
      // abort starts in the same cycle.
      F_REQ:
      if (cp_rd_ready) begin
        st_next = F_DATA;
        rd_valid_next = 1'b0;
      end else if (aborting || abort_start) begin
        st_next = F_PICK;
        rd_valid_next = 1'b0;
      end
      F_DATA: begin
        if (rd_beat_valid && rd_beat_last) begin
          st_next = F_DONE;
        end
      end
      F_DONE: begin
        if (cm_vld_reg) begin
          st_next = F_PICK;
        end
      end
      default: st_next = F_PICK;
    endcase
    if (flush) begin
      st_next = F_PICK;
      rd_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      st_reg <= F_PICK;
      ring_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
    end else begin
      st_reg <= st_next;
      ring_reg <= ring_next;
      rd_valid_reg <= rd_valid_next;
    end
  end

  // ---------------------------------------------------------------------
  // Beat assembly into the staging register
  // ---------------------------------------------------------------------
  wire beat_in = rd_beat_valid & (st_reg == F_DATA);
  wire beat_err = (rd_beat_resp != `NH_RESP_OKAY);

  always @* begin
    beat_next = beat_reg;
    k_next = k_reg;
    err_acc_next = err_acc_reg;
    stage_vld_next = 1'b0;
    if (beat_in) begin
      err_acc_next = err_acc_reg | beat_err;
      if (beat_last_of_desc) begin
        beat_next = {BEAT_W{1'b0}};
        k_next = k_reg + 2'd1;
        stage_vld_next = 1'b1;
      end else begin
        beat_next = beat_reg + 1'b1;
      end
      if (rd_beat_last) begin
        beat_next = {BEAT_W{1'b0}};
        k_next = 2'd0;
        err_acc_next = 1'b0;
        stage_vld_next = 1'b1;
      end
    end
    if (flush) begin
      beat_next = {BEAT_W{1'b0}};
      k_next = 2'd0;
      err_acc_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      beat_reg <= {BEAT_W{1'b0}};
      k_reg <= 2'd0;
      err_acc_reg <= 1'b0;
      stage_vld_reg <= 1'b0;
    end else begin
      beat_reg <= beat_next;
      k_reg <= k_next;
      err_acc_reg <= err_acc_next;
      stage_vld_reg <= stage_vld_next;
    end
  end

  // Staging data (datapath, loaded per beat): each beat slot of the
  // descriptor is a register on its own gated clock, enabled when a beat
  // arrives for that slot, so the slots need no hold multiplexer.
  genvar gb;
  generate
    for (gb = 0; gb < BPD; gb = gb + 1) begin : g_stage
      wire slot_en;
      wire slot_gclk;
      reg [AXI_DATA_W-1:0] slot_reg;
      if (BPD == 1) begin : g_one
        assign slot_en = beat_in;
      end else begin : g_beats
        localparam integer SLOT_I = gb;
        localparam [BEAT_W-1:0] SLOT = SLOT_I[BEAT_W-1:0];
        assign slot_en = beat_in & (beat_reg == SLOT);
      end

      nh_clock_gate u_cg (
          .clk    (clk),
          .en     (slot_en),
          .test_en(1'b0),
          .gclk   (slot_gclk)
      );

      always @(posedge slot_gclk) begin
        slot_reg <= rd_beat_data;
      end

      assign stage_data[gb*AXI_DATA_W+:AXI_DATA_W] = slot_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (beat_in) begin
      stage_k_reg <= k_reg;
      stage_last_reg <= rd_beat_last;
      stage_err_reg <= err_acc_reg | beat_err;
    end
  end

  // ---------------------------------------------------------------------
  // Queue write stage and commit
  // ---------------------------------------------------------------------
  wire stage_je = (stage_data[`NH_HDR_OPCODE] == `NH_OP_JOB_END);
  wire wr_go = stage_vld_reg & ~drop_reg & ~aborting;

  always @* begin
    drop_next = drop_reg;
    wcnt_next = wcnt_reg;
    je_seen_next = je_seen_reg;
    jb_seen_next = jb_seen_reg;
    cm_vld_next = 1'b0;
    cm_ok_next = cm_ok_reg;
    cm_je_next = cm_je_reg;
    cm_jb_next = cm_jb_reg;
    cm_n_next = cm_n_reg;
    cm_discard_next = cm_discard_reg;
    if (wr_go) begin
      wcnt_next = wcnt_reg + 3'd1;
      if (stage_je) begin
        drop_next = 1'b1;
        je_seen_next = 1'b1;
      end
      if (wr_jb_ok) begin
        jb_seen_next = 1'b1;
      end
    end
    if (stage_vld_reg && stage_last_reg) begin
      cm_vld_next = 1'b1;
      cm_ok_next = ~stage_err_reg;
      cm_je_next = je_seen_next;
      cm_jb_next = jb_seen_next;
      cm_n_next = wcnt_next;
      cm_discard_next = aborting;
      drop_next = 1'b0;
      wcnt_next = 3'd0;
      je_seen_next = 1'b0;
      jb_seen_next = 1'b0;
    end
    if (flush) begin
      drop_next = 1'b0;
      wcnt_next = 3'd0;
      je_seen_next = 1'b0;
      jb_seen_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      drop_reg <= 1'b0;
      wcnt_reg <= 3'd0;
      je_seen_reg <= 1'b0;
      jb_seen_reg <= 1'b0;
      cm_vld_reg <= 1'b0;
      cm_ok_reg <= 1'b0;
      cm_je_reg <= 1'b0;
      cm_jb_reg <= 1'b0;
      cm_n_reg <= 3'd0;
      cm_discard_reg <= 1'b0;
    end else begin
      drop_reg <= drop_next;
      wcnt_reg <= wcnt_next;
      je_seen_reg <= je_seen_next;
      jb_seen_reg <= jb_seen_next;
      cm_vld_reg <= cm_vld_next;
      cm_ok_reg <= cm_ok_next;
      cm_je_reg <= cm_je_next;
      cm_jb_reg <= cm_jb_next;
      cm_n_reg <= cm_n_next;
      cm_discard_reg <= cm_discard_next;
    end
  end

  wire cm_apply = cm_vld_reg & ~cm_discard_reg & ~aborting;

  // ---------------------------------------------------------------------
  // Ring indices, halted flags, fetch error
  // ---------------------------------------------------------------------
  wire [15:0] fidx_adv = sel_fidx + {13'd0, cm_n_reg};
  wire fidx_wrap = (fidx_adv == sel_size);

  integer r;
  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      fidx_next[r] = fidx_reg[r];
      cons_next[r] = cons_reg[r];
      halted_next[r] = halted_reg[r];
    end
    boundary_next = boundary_reg;
    err_next = err_reg;
    // Retirement advances the consumer index of the descriptor's ring.
    if (retire_valid) begin
      if (cons_reg[retire_ring] + 16'd1 == ring_size[16*retire_ring+:16]) begin
        cons_next[retire_ring] = 16'd0;
      end else begin
        cons_next[retire_ring] = cons_reg[retire_ring] + 16'd1;
      end
    end
    // The fetch leaves the boundary at a fetched JOB_BEGIN without a static
    // error and returns to it at a fetched JOB_END (the last descriptor
    // written from its burst); a descriptor outside a job, a JOB_BEGIN with a
    // static error among them (it starts no job), leaves it at the boundary.
    if (cm_apply) begin
      if (cm_ok_reg) begin
        fidx_next[ring_reg] = fidx_wrap ? 16'd0 : fidx_adv;
        if (cm_je_reg) begin
          boundary_next = 1'b1;
        end else if (cm_jb_reg) begin
          boundary_next = 1'b0;
        end
      end else begin
        err_next = 1'b1;
      end
    end
    for (r = 0; r < 2; r = r + 1) begin
      if (ring_restart[r]) begin
        halted_next[r] = 1'b0;
      end
    end
    // Requeue: the queue held only entries that had not issued; both rings
    // refetch from their consumer index, ring 0 first.
    if (rq_reg) begin
      boundary_next = 1'b1;
      for (r = 0; r < 2; r = r + 1) fidx_next[r] = cons_reg[r];
    end
    // Abort flush: the aborted ring discards every pending descriptor and
    // halts; the other ring refetches what was flushed from the queue.
    if (flush) begin
      boundary_next = 1'b1;
      err_next = 1'b0;
      for (r = 0; r < 2; r = r + 1) begin
        if (flush_ring_valid && flush_ring == r[0]) begin
          cons_next[r] = ring_prod[16*r+:16];
          fidx_next[r] = ring_prod[16*r+:16];
          halted_next[r] = 1'b1;
        end else begin
          fidx_next[r] = cons_reg[r];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fidx_reg[0] <= 16'd0;
      fidx_reg[1] <= 16'd0;
      cons_reg[0] <= 16'd0;
      cons_reg[1] <= 16'd0;
      halted_reg <= 2'b00;
      boundary_reg <= 1'b1;
      err_reg <= 1'b0;
    end else begin
      fidx_reg[0] <= fidx_next[0];
      fidx_reg[1] <= fidx_next[1];
      cons_reg[0] <= cons_next[0];
      cons_reg[1] <= cons_next[1];
      halted_reg <= halted_next;
      boundary_reg <= boundary_next;
      err_reg <= err_next;
    end
  end

  always @(posedge clk) begin
    if (cm_apply && !cm_ok_reg) begin
      err_ring_reg <= ring_reg;
      err_addr_reg <= addr_reg;
    end
  end

  // Ring state: halted; running while the enabled ring has pending
  // descriptors, descriptors of the ring are in the queue, or the fetch is
  // inside one of its jobs; idle otherwise.
  integer rs;
  always @* begin
    for (rs = 0; rs < 2; rs = rs + 1) begin
      if (halted_reg[rs]) begin
        rstate_next[rs] = `NH_RING_ST_HALTED;
      end else if ((fidx_reg[rs] != cons_reg[rs]) || (!boundary_reg && ring_reg == rs[0]) ||
                   (ring_enable[rs] && cons_reg[rs] != ring_prod[16*rs+:16])) begin
        rstate_next[rs] = `NH_RING_ST_RUNNING;
      end else begin
        rstate_next[rs] = `NH_RING_ST_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rstate_reg[0] <= `NH_RING_ST_IDLE;
      rstate_reg[1] <= `NH_RING_ST_IDLE;
    end else begin
      rstate_reg[0] <= rstate_next[0];
      rstate_reg[1] <= rstate_next[1];
    end
  end

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------
  assign ring_cons = {cons_reg[1], cons_reg[0]};
  assign ring_state = {rstate_reg[1], rstate_reg[0]};
  assign wr_valid = wr_go;
  assign wr_k = stage_k_reg;
  assign wr_desc = stage_data;
  assign wr_ring = ring_reg;
  assign wr_idx = sel_fidx + {14'd0, stage_k_reg};
  // The burst started at the boundary and no JOB_BEGIN that starts a job was
  // written before this descriptor: the job check at issue fails it (no job
  // can be active when it issues, since every older entry is at or before the
  // last JOB_END or a JOB_BEGIN that failed its static check).
  assign wr_outside = boundary_reg & ~jb_seen_reg & ~wr_jb_ok;
  assign commit_valid = cm_apply;
  assign commit_ok = cm_ok_reg;
  assign commit_n = cm_n_reg;
  assign fetch_err = err_reg;
  assign fetch_err_ring = err_ring_reg;
  assign fetch_err_addr = err_addr_reg;
  assign rd_idle = (st_reg != F_DATA) && (st_reg != F_DONE);
  assign fetch_busy = (st_reg != F_PICK);
  assign hold_r1 = r1_hold;
  assign requeue = rq_reg;
  assign cp_rd_valid = rd_valid_reg;
  assign cp_rd_addr = addr_reg;
  assign cp_rd_len = rd_len_reg;

endmodule

// nh_attn_many_pick: pick stage of the MANY scheduler. Each cycle in which
// pick_en is high it takes the first eligible sub-command in the page's
// order (K, V, QK, PV, P1, FLAG, P2, the refetch sub-commands KL, LA, R1,
// P2R, PVR, IMP, TS) whose engine shows ready and whose completion FIFO has
// room, and forms its fields for the P register of nh_attn_many_desc: a
// fetch chunk (on K_CHAN or V_CHAN, alternating), a pair (from the walk for
// QK^T, from the slot table for the others), a row group of a pass or a
// flagged row of the refetch queue. Holds the row-group walks of the three
// passes (nh_attn_many_gw), which step at their picks and give the
// eligibility of ATT_P1, ATT_FLAG and ATT_P2. Latency: combinational pick
// and fields (registered in the P register); the walks are registered.
// Handshakes: a pick pushes its type into the completion FIFO of its port
// (push, only with room). Abort and command start: clear resets the walks.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_many_pick #(
    parameter integer QB  = 32,
    parameter integer VRL = 4,
    parameter integer RCL = 5,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W = 20
) (
    // Clock, reset, clear at a command start or an abort
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      clear,
    // Pick allowed (running, nothing in the P or offer register, no error)
    input  wire                      pick_en,
    // Eligibility of the other streams and of the refetch queue
    input  wire                      e_k,
    input  wire                      e_v,
    input  wire                      e_qk,
    input  wire                      e_pv,
    input  wire                      e_imp,
    input  wire                      e_ts,
    input  wire                      rf_e_kl,
    input  wire                      rf_e_la,
    input  wire                      rf_e_r1,
    input  wire                      rf_e_p2r,
    input  wire                      rf_e_pvr,
    // Engine readiness and completion FIFO room per logical port
    input  wire [  `NH_AT_OWN_W-1:0] att_cmd_ready,
    input  wire [               3:0] room,
    // Completions of QK^T, ATT_P1 and ATT_FLAG (the passes' rules)
    input  wire [              15:0] qk_c,
    input  wire [              15:0] p1_c,
    input  wire [              15:0] flag_c,
    // Command fields (stable while running)
    input  wire                      causal,
    input  wire                      nibble,
    input  wire [               1:0] k_chan,
    input  wire [               1:0] v_chan,
    input  wire [               2:0] dim_log,
    input  wire [              15:0] kept,
    input  wire [              31:0] tp,
    // Fetch streams: chunks issued, chunk count and last length, memory
    // addresses (nh_attn_fetch) and scratchpad addresses of the next chunks;
    // keys fetched for the command
    input  wire [              15:0] k_i,
    input  wire [              15:0] v_i,
    input  wire [              15:0] nf,
    input  wire [              15:0] nflast,
    input  wire [ `NH_AXI_ADDR_W-1:0] k_mem,
    input  wire [ `NH_AXI_ADDR_W-1:0] v_mem,
    input  wire [              31:0] k_spad,
    input  wire [              31:0] v_spad,
    input  wire [              15:0] nmax,
    // Pair streams: QK^T issued, slots of the next PV and IMP
    input  wire [              15:0] qk_i,
    input  wire                      pv_s,
    input  wire                      imp_s,
    // The pair of the next QK^T (nh_attn_many_pair)
    input  wire [               3:0] it_h,
    input  wire [               5:0] it_qb,
    input  wire [              16:0] it_qp,
    input  wire [              15:0] it_nb,
    input  wire [              31:0] it_qrow,
    // Slot table entries 0 and 1
    input  wire [               3:0] sl_h0,
    input  wire [               3:0] sl_h1,
    input  wire [               5:0] sl_qb0,
    input  wire [               5:0] sl_qb1,
    input  wire [              16:0] sl_qp0,
    input  wire [              16:0] sl_qp1,
    input  wire [              15:0] sl_nb0,
    input  wire [              15:0] sl_nb1,
    input  wire [              31:0] sl_orow0,
    input  wire [              31:0] sl_orow1,
    input  wire [              15:0] sl_init0,
    input  wire [              15:0] sl_init1,
    input  wire [              15:0] sl_kpvr0,
    input  wire [              15:0] sl_kpvr1,
    // Refetch queue (nh_attn_many_rfq): flag masks and the fields of its
    // sub-commands
    input  wire [            QB-1:0] rf_f0,
    input  wire [            QB-1:0] rf_f1,
    input  wire                      rf_kl_slot,
    input  wire [               3:0] rf_kl_head,
    input  wire [ `NH_AXI_ADDR_W-1:0] rf_kl_mem,
    input  wire [              31:0] rf_kl_spad,
    input  wire [              15:0] rf_kl_first,
    input  wire [              15:0] rf_kl_n,
    input  wire                      rf_la_slot,
    input  wire [              31:0] rf_la_qaddr,
    input  wire                      rf_r1_slot,
    input  wire [               5:0] rf_r1_row,
    input  wire [              31:0] rf_r1_soff,
    input  wire                      rf_p2r_slot,
    input  wire [               5:0] rf_p2r_row,
    input  wire [              31:0] rf_p2r_soff,
    input  wire [              31:0] rf_p2r_poff,
    input  wire                      rf_pvr_slot,
    input  wire [              31:0] rf_pvr_poff,
    input  wire [              31:0] rf_pvr_orow,
    // Picked sub-command and its fields
    output reg                       pick,
    output reg  [ `NH_AT_TYPE_W-1:0] pick_type,
    output reg  [              15:0] pick_first,
    output wire                      pick_alt,
    output reg  [              15:0] pick_n,
    output reg  [ `NH_AXI_ADDR_W-1:0] pick_mem,
    output reg  [              31:0] pick_spad,
    output reg                       pick_slot,
    output reg  [               5:0] pick_rows,
    output reg  [               5:0] pick_r0,
    output reg  [              31:0] pick_soff,
    output reg  [              31:0] pick_poff,
    output wire [              16:0] pick_qp,
    output reg  [               3:0] pick_head,
    output wire [              31:0] pick_head_d,
    output reg  [              31:0] pick_qrow,
    output reg  [              31:0] pick_orow,
    output reg  [              31:0] pick_rmask,
    output reg                       pick_many,
    output reg  [              15:0] pick_aux,
    // Completion FIFO push of the picked type
    output wire [               3:0] push,
    output wire [ `NH_AT_TYPE_W+4:0] push_data
);

  localparam integer VR = 1 << VRL;
  localparam integer PK = 0;  // logical ports: K_CHAN, V_CHAN, ARRAY, VECTOR
  localparam integer PV = 1;
  localparam integer PA = 2;
  localparam integer PE = 3;
  localparam integer E_ARRAY = 4;
  localparam integer E_VECTOR = 5;
  localparam [15:0] ONE = 16'd1;
  localparam [15:0] RC16 = 16'd1 << RCL;

  generate
    if (VR > QB || VR > 16 || QB > 32 || QB < 4 || RCL < 3) begin : g_check_params
      $fatal(1, "nh_attn_many_pick: blocks of 4..32 rows, row groups of at most 16 rows");
    end
  endgenerate

  // Slot table as two-entry arrays, indexed by a pair's slot
  wire [3:0] sl_h[0:1];
  wire [5:0] sl_qb[0:1];
  wire [16:0] sl_qp[0:1];
  wire [15:0] sl_nb[0:1];
  wire [31:0] sl_orow[0:1];
  wire [15:0] sl_init[0:1];
  wire [15:0] sl_kpvr[0:1];
  assign sl_h[0] = sl_h0;
  assign sl_h[1] = sl_h1;
  assign sl_qb[0] = sl_qb0;
  assign sl_qb[1] = sl_qb1;
  assign sl_qp[0] = sl_qp0;
  assign sl_qp[1] = sl_qp1;
  assign sl_nb[0] = sl_nb0;
  assign sl_nb[1] = sl_nb1;
  assign sl_orow[0] = sl_orow0;
  assign sl_orow[1] = sl_orow1;
  assign sl_init[0] = sl_init0;
  assign sl_init[1] = sl_init1;
  assign sl_kpvr[0] = sl_kpvr0;
  assign sl_kpvr[1] = sl_kpvr1;

  // ---------------------------------------------------------------------
  // Row-group walks of the passes (pair, first row of the group, score and
  // P offsets); FLAG and ATT_P2 also count their groups (the sequence of
  // ATT_P1)
  // ---------------------------------------------------------------------
  wire [15:0] p1_j;
  wire [15:0] p1_ops;
  wire [15:0] fl_j;
  wire [15:0] fl_ops;
  wire [15:0] p2_j;
  wire [15:0] p2_ops;
  wire p1_s;
  wire fl_s;
  wire p2_s;
  wire [5:0] p1_rows;
  wire [5:0] fl_rows;
  wire [5:0] p2_rows;
  wire [5:0] p1_r0;
  wire [5:0] fl_r0;
  wire [5:0] p2_r0;
  wire [31:0] p1_soff;
  wire [31:0] p2_soff;
  wire [31:0] p2_poff;
  wire [31:0] p1_poff;
  wire [31:0] fl_soff;
  wire [31:0] fl_poff;
  wire p1_last;
  wire fl_last;
  wire p2_last;
  wire [31:0] g_soff_step = tp << (VRL + 2);
  wire [31:0] g_poff_step = tp << VRL;
  wire pick_p1 = pick & (pick_type == `NH_AT_P1);
  wire pick_fl = pick & (pick_type == `NH_AT_FLAG);
  wire pick_p2 = pick & (pick_type == `NH_AT_P2U);
  wire e_p1 = (p1_j < qk_c);
  wire e_flag = nibble & (fl_ops < p1_c);
  wire e_p2 = (p2_ops < (nibble ? flag_c : p1_c));

  nh_attn_many_gw #(
      .VR  (VR),
      .SA_W(SA_W)
  ) u_gw_p1 (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .qb0      (sl_qb[0]),
      .qb1      (sl_qb[1]),
      .soff_step(g_soff_step),
      .poff_step(g_poff_step),
      .take     (pick_p1),
      .j        (p1_j),
      .ops      (p1_ops),
      .slot     (p1_s),
      .rows     (p1_rows),
      .r0       (p1_r0),
      .soff     (p1_soff),
      .poff     (p1_poff),
      .last     (p1_last)
  );

  nh_attn_many_gw #(
      .VR  (VR),
      .SA_W(SA_W)
  ) u_gw_flag (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .qb0      (sl_qb[0]),
      .qb1      (sl_qb[1]),
      .soff_step(g_soff_step),
      .poff_step(g_poff_step),
      .take     (pick_fl),
      .j        (fl_j),
      .ops      (fl_ops),
      .slot     (fl_s),
      .rows     (fl_rows),
      .r0       (fl_r0),
      .soff     (fl_soff),
      .poff     (fl_poff),
      .last     (fl_last)
  );

  nh_attn_many_gw #(
      .VR  (VR),
      .SA_W(SA_W)
  ) u_gw_p2 (
      .clk      (clk),
      .rst      (rst),
      .clear    (clear),
      .qb0      (sl_qb[0]),
      .qb1      (sl_qb[1]),
      .soff_step(g_soff_step),
      .poff_step(g_poff_step),
      .take     (pick_p2),
      .j        (p2_j),
      .ops      (p2_ops),
      .slot     (p2_s),
      .rows     (p2_rows),
      .r0       (p2_r0),
      .soff     (p2_soff),
      .poff     (p2_poff),
      .last     (p2_last)
  );

  // Outputs of the walks that P1 and FLAG do not use
  wire unused_gw = ^{p1_ops, p1_poff, fl_j, p2_j, fl_soff, fl_poff, p1_last, fl_last, p2_last};

  // ---------------------------------------------------------------------
  // Engine readiness per logical port and the pick
  // ---------------------------------------------------------------------
  wire go_k = att_cmd_ready[{1'b0, k_chan}] & room[PK];
  wire go_v = att_cmd_ready[{1'b0, v_chan}] & room[PV];
  // Channel of the next K and V chunk: K_CHAN (port PK) or V_CHAN (PV)
  wire k_on_v = k_i[0];
  wire v_on_k = v_i[0];
  wire go_kc = k_on_v ? go_v : go_k;
  wire go_vc = v_on_k ? go_k : go_v;
  wire go_a = att_cmd_ready[E_ARRAY] & room[PA];
  wire go_e = att_cmd_ready[E_VECTOR] & room[PE];

  // Pick order of the page: K, V, QK, PV, P1, FLAG, P2, the refetch
  // sub-commands, IMP, TS.
  reg [1:0] pick_port;
  always @* begin
    pick = pick_en;
    pick_type = `NH_AT_K;
    pick_port = PK[1:0];
    if (e_k & go_kc) begin
      pick_type = `NH_AT_K;
      pick_port = k_on_v ? PV[1:0] : PK[1:0];
    end else if (e_v & go_vc) begin
      pick_type = `NH_AT_V;
      pick_port = v_on_k ? PK[1:0] : PV[1:0];
    end else if (e_qk & go_a) begin
      pick_type = `NH_AT_A;
      pick_port = PA[1:0];
    end else if (e_pv & go_a) begin
      pick_type = `NH_AT_PV;
      pick_port = PA[1:0];
    end else if (e_p1 & go_e) begin
      pick_type = `NH_AT_P1;
      pick_port = PE[1:0];
    end else if (e_flag & go_e) begin
      pick_type = `NH_AT_FLAG;
      pick_port = PE[1:0];
    end else if (e_p2 & go_e) begin
      pick_type = `NH_AT_P2U;
      pick_port = PE[1:0];
    end else if (rf_e_kl & go_k) begin
      pick_type = `NH_AT_KL;
    end else if (rf_e_la & go_a) begin
      pick_type = `NH_AT_LA;
      pick_port = PA[1:0];
    end else if (rf_e_r1 & go_e) begin
      pick_type = `NH_AT_R1;
      pick_port = PE[1:0];
    end else if (rf_e_p2r & go_e) begin
      pick_type = `NH_AT_P2H;
      pick_port = PE[1:0];
    end else if (rf_e_pvr & go_a) begin
      pick_type = `NH_AT_PVL;
      pick_port = PA[1:0];
    end else if (e_imp & go_e) begin
      pick_type = `NH_AT_IMP;
      pick_port = PE[1:0];
    end else if (e_ts & go_e) begin
      pick_type = `NH_AT_TS;
      pick_port = PE[1:0];
    end else begin
      pick = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // Fields of the picked sub-command: a fetch chunk, a pair (from the walk
  // for QK^T, from the slot table for the others), a row group of a pass or
  // a flagged row of the refetch queue.
  // ---------------------------------------------------------------------
  // Mask of the first n rows
  function automatic [31:0] rows_mask;
    input [5:0] n;
    begin
      rows_mask = (n >= 6'd32) ? 32'hFFFF_FFFF : ((32'd1 << n[4:0]) - 32'd1);
    end
  endfunction

  wire [15:0] f_idx = (pick_type == `NH_AT_K) ? k_i : v_i;
  wire f_last = (f_idx == nf - ONE);
  // Row groups of the three pass walks: rows of the group, last group of
  // its pair when at most VR rows remain.
  // ATT_P2 of a group: its flagged rows are left out (pq = 0 with MANY).
  wire [QB-1:0] p2_f = (p2_s ? rf_f1 : rf_f0) >> p2_r0;
  wire [31:0] p2_f32 = {{(32 - QB) {1'b0}}, p2_f} & rows_mask(p2_rows);

  reg pick_hd;
  assign pick_alt = ((pick_type == `NH_AT_K) | (pick_type == `NH_AT_V)) & f_idx[0];
  always @* begin
    pick_slot = 1'b0;
    pick_first = f_idx << RCL;
    pick_n = f_last ? nflast : RC16;
    pick_mem = (pick_type == `NH_AT_K) ? k_mem : v_mem;
    pick_spad = (pick_type == `NH_AT_K) ? k_spad : v_spad;
    pick_rows = 6'd1;
    pick_r0 = 6'd0;
    pick_soff = 32'd0;
    pick_poff = 32'd0;
    pick_qrow = 32'd0;
    pick_orow = 32'd0;
    pick_head = 4'd0;
    pick_hd = 1'b0;
    pick_rmask = 32'd1;
    pick_many = causal;
    pick_aux = 16'd0;
    case (pick_type)
      `NH_AT_KL: begin
        pick_slot = rf_kl_slot;
        pick_first = rf_kl_first;
        pick_n = rf_kl_n;
        pick_mem = rf_kl_mem;
        pick_spad = rf_kl_spad;
        pick_head = rf_kl_head;
      end
      `NH_AT_A: begin
        pick_slot = qk_i[0];
        pick_head = it_h;
        pick_hd = 1'b1;
        pick_rows = it_qb;
        pick_n = it_nb;
        pick_qrow = it_qrow;
      end
      `NH_AT_PV: begin
        pick_slot = pv_s;
        pick_head = sl_h[pv_s];
        pick_hd = 1'b1;
        pick_rows = sl_qb[pv_s];
        pick_n = sl_nb[pv_s];
        pick_orow = sl_orow[pv_s];
      end
      `NH_AT_P1: begin
        pick_slot = p1_s;
        pick_rows = p1_rows;
        pick_r0 = p1_r0;
        pick_soff = p1_soff;
        pick_n = sl_nb[p1_s];
        pick_rmask = rows_mask(p1_rows);
      end
      `NH_AT_FLAG: begin
        pick_slot = fl_s;
        pick_rows = fl_rows;
        pick_r0 = fl_r0;
        pick_rmask = rows_mask(fl_rows);
        pick_many = 1'b0;
      end
      `NH_AT_P2U: begin
        pick_slot = p2_s;
        pick_rows = p2_rows;
        pick_r0 = p2_r0;
        pick_soff = p2_soff;
        pick_poff = p2_poff;
        pick_n = sl_nb[p2_s];
        pick_rmask = rows_mask(p2_rows) & ~p2_f32;
        pick_many = causal | (p2_f32 != 32'd0);
      end
      `NH_AT_LA: begin
        pick_slot = rf_la_slot;
        pick_n = sl_nb[rf_la_slot];
        pick_qrow = rf_la_qaddr;
      end
      `NH_AT_R1: begin
        pick_slot = rf_r1_slot;
        pick_r0 = rf_r1_row;
        pick_soff = rf_r1_soff;
        pick_n = sl_nb[rf_r1_slot];
      end
      `NH_AT_P2H: begin
        pick_slot = rf_p2r_slot;
        pick_r0 = rf_p2r_row;
        pick_soff = rf_p2r_soff;
        pick_poff = rf_p2r_poff;
        pick_n = sl_nb[rf_p2r_slot];
      end
      `NH_AT_PVL: begin
        pick_slot = rf_pvr_slot;
        pick_head = sl_h[rf_pvr_slot];
        pick_poff = rf_pvr_poff;
        pick_orow = rf_pvr_orow;
        pick_n = sl_nb[rf_pvr_slot];
        pick_aux = sl_kpvr[rf_pvr_slot];
      end
      `NH_AT_IMP: begin
        pick_slot = imp_s;
        pick_rows = sl_qb[imp_s];
        pick_n = sl_nb[imp_s];
        pick_rmask = rows_mask(sl_qb[imp_s]);
        pick_many = 1'b1;
        pick_aux = sl_init[imp_s];
      end
      `NH_AT_TS: begin
        pick_n = kept;
        pick_many = 1'b1;
        // Every position a pair reached holds its delta; with no pair
        // nothing is read (every update +0).
        pick_aux = (qk_i == 16'd0) ? 16'd0 : nmax;
      end
      default: pick_slot = 1'b0;
    endcase
  end

  // Slot of the pair-level fields (QP_b): from the walk for QK^T
  assign pick_qp = (pick_type == `NH_AT_A) ? it_qp : sl_qp[pick_slot];

  assign push_data = {pick_type, 1'b0, (pick_type == `NH_AT_KL) ? rf_kl_head : 4'd0};
  assign push = {4{pick}} & (4'b0001 << pick_port);


  // h*D: the head's block of a Q row, of the K and V regions and of an O row
  assign pick_head_d = pick_hd ? ({28'd0, pick_head} << dim_log) : 32'd0;

endmodule

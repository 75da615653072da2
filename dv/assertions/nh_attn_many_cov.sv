// nh_attn_many_cov: cover points of the MANY (prefill) path of the
// attention sequencer, attached with bind to nh_attn and taken from its
// ports only (the ATTN issue port and the sub-command offers and
// completions, attention sequencer page, "Many queries (prefill)"). A QK
// sub-command is the plain MATMUL with C_TRANS (rows = keys n_b, columns =
// the block's queries); an LA is the grouped MATMUL of the low plane. Covers:
// a QK that skips at least one numeric chunk of keys by the causal rule
// (CAUSAL, no keep list, n_b + ARRAY_ROWS <= T); a QK of a partial query
// block (fewer than ARRAY_ROWS queries); a QK or MANY PV taken while an LA
// of a flagged row is outstanding on the ARRAY engine (issued, not yet
// completed): the refetch of a row overlapping another pair's compute.
`include "nh_defs.vh"
`include "nh_attn_defs.vh"

module nh_attn_many_cov #(
    parameter integer ARRAY_ROWS = 32
) (
    input logic                    clk,
    input logic                    rst,
    // ATTN engine issue port
    input logic                    cmd_valid,
    input logic                    cmd_ready,
    input logic [  `NH_DESC_W-1:0] cmd_desc,
    input logic                    cpl_valid,
    // Owned engine ports
    input logic [`NH_AT_OWN_W-1:0] att_cmd_valid,
    input logic [`NH_AT_OWN_W-1:0] att_cmd_ready,
    input logic [  `NH_DESC_W-1:0] att_cmd_desc,
    input logic [`NH_AT_OWN_W-1:0] att_cpl_valid
);

  // Word 13 of a MATMUL is its mode word; word 1 of every descriptor holds
  // the keep-list fields.
  localparam integer MODE_WORD = 13;
  localparam integer KL_WORD = 1;
  localparam integer ARRAY_PORT = {28'd0, `NH_ENG_ARRAY};
  localparam integer INFLIGHT = 8;

  logic                  many_q;
  logic                  causal_q;
  logic                  kl_tokens_q;
  logic [          15:0] t_q;
  logic [          31:0] mm_flags;
  logic [          31:0] mm_dim0;
  logic [          31:0] mm_mode;
  logic                  array_take;
  logic                  is_matmul;
  logic                  is_qk;
  logic                  is_many_pv;
  logic                  is_la;
  logic [          31:0] attn_flags;
  logic [          31:0] attn_dim;
  logic [          31:0] attn_kl;
  logic [INFLIGHT-1:0]   kind_q;
  logic [INFLIGHT-1:0]   kind_next;
  logic [           3:0] count_next;
  logic                  array_done;
  logic [           3:0] count_q;
  logic [           3:0] la_count_q;
  logic                  pop_la;
  logic                  skip_chunk;
  logic                  partial_block;
  logic                  refetch_overlap;

  assign attn_flags = cmd_desc[32*`NH_ATTN_FLAGS_WORD+:32];
  assign attn_dim   = cmd_desc[32*`NH_ATTN_DIM_WORD+:32];
  assign attn_kl    = cmd_desc[32*KL_WORD+:32];
  assign mm_flags   = att_cmd_desc[32*`NH_AR_FLAGS_WORD+:32];
  assign mm_dim0    = att_cmd_desc[32*`NH_AR_DIM0_WORD+:32];
  assign mm_mode    = att_cmd_desc[32*MODE_WORD+:32];
  assign array_take = att_cmd_valid[ARRAY_PORT] && att_cmd_ready[ARRAY_PORT];
  assign is_matmul  = att_cmd_desc[`NH_HDR_OPCODE] == `NH_OP_MATMUL;
  assign is_qk      = is_matmul && !mm_mode[`NH_AT_MM_GROUPED] && mm_mode[`NH_AT_MM_C_TRANS];
  assign is_many_pv = is_matmul && !mm_mode[`NH_AT_MM_GROUPED] && mm_mode[`NH_AT_MM_FP_PATH]
                      && mm_flags[`NH_AR_B_KMAJOR];
  assign is_la      = is_matmul && mm_mode[`NH_AT_MM_GROUPED]
                      && mm_mode[`NH_AT_MM_A_PLANE] == `NH_AT_PLANE_LO;
  // The ARRAY engine completes its sub-commands in issue order: the oldest
  // kind leaves at each completion.
  assign array_done = att_cpl_valid[ARRAY_PORT] && count_q != 4'd0;
  assign pop_la     = array_done && kind_q[0];

  // Fields of the running ATTN command, taken at its issue handshake.
  always_ff @(posedge clk) begin
    if (rst) begin
      many_q      <= 1'b0;
      causal_q    <= 1'b0;
      kl_tokens_q <= 1'b0;
      t_q         <= '0;
    end else if (cmd_valid && cmd_ready) begin
      many_q      <= attn_flags[`NH_ATTN_MANY];
      causal_q    <= attn_flags[`NH_ATTN_CAUSAL];
      kl_tokens_q <= attn_kl[`NH_HDR_KL_TOKENS];
      t_q         <= attn_dim[`NH_ATTN_T];
    end
  end

  // Kinds of the sub-commands outstanding on the ARRAY engine (1: LA), the
  // oldest in bit 0; a completion shifts it out before a take is appended.
  // They restart with each ATTN command (an aborted one leaves no count).
  always_comb begin
    kind_next  = array_done ? kind_q >> 1 : kind_q;
    count_next = array_done ? count_q - 4'd1 : count_q;
    if (array_take && {28'd0, count_next} < INFLIGHT) begin
      kind_next[count_next[2:0]] = is_la;
      count_next = count_next + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst || cpl_valid || (cmd_valid && cmd_ready)) begin
      kind_q     <= '0;
      count_q    <= '0;
      la_count_q <= '0;
    end else begin
      kind_q     <= kind_next;
      count_q    <= count_next;
      la_count_q <= la_count_q + {3'd0, array_take && is_la} - {3'd0, pop_la};
    end
  end

  assign skip_chunk = array_take && is_qk && many_q && causal_q && !kl_tokens_q
                      && ({16'd0, mm_dim0[`NH_AR_M]} + ARRAY_ROWS <= {16'd0, t_q});
  assign partial_block = array_take && is_qk && many_q && {16'd0, mm_dim0[`NH_AR_N]} < ARRAY_ROWS;
  assign refetch_overlap = array_take && (is_qk || is_many_pv) && many_q && la_count_q != 4'd0;

  c_many_skip_chunk :
  cover property (@(posedge clk) disable iff (rst) skip_chunk);
  c_many_partial_block :
  cover property (@(posedge clk) disable iff (rst) partial_block);
  c_many_refetch_overlap :
  cover property (@(posedge clk) disable iff (rst) refetch_overlap);

endmodule

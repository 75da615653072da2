// nh_vec_cmd: VECTOR engine issue port and fault event port of the vector unit.
// Function: holds one accepted VECTOR command (VEC or FTAB_LOAD) and asks the
// owner for a pipeline cycle (vcmd_pend). In the granted cycle the command
// enters stage 1 as a token and moves through a delay line aligned with the
// pipeline's stage registers; at stage 6 it completes with NH_ST_NO_ENGINE
// and an NH_FLT_DESC event (its operations are not in this release). The
// fault event port carries the parameter poison events of nh_vec_param
// first; a descriptor fault that meets one is held for one cycle.
// Handshakes: cmd_valid/cmd_ready (cmd_ready from a flop, low while a command
// is held); vtok_inject is the owner's grant of vcmd_pend in the same cycle.
// Latency: cpl_valid, progress and the fault event follow vtok_inject by
// STAGES + 1 cycles; the earliest grant is one cycle after acceptance.
// Abort: the held command and the tokens are dropped in the first cycle, so
// no completion or new descriptor fault follows; an event already held for
// the fault port is still reported in the next cycle.
`include "nh_defs.vh"

module nh_vec_cmd #(
    parameter integer TAG_W  = 4,
    // Stage registers of the vector pipeline (stage 6 is the output slot)
    parameter integer STAGES = 5
) (
    input wire clk,
    input wire rst,
    // VECTOR engine issue port
    input wire cmd_valid,
    output reg cmd_ready,
    // Only the opcode (7:0) and job (15:8) of the header are used in this
    // release.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`NH_DESC_W-1:0] cmd_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [TAG_W-1:0] cmd_tag,
    output reg cpl_valid,
    output wire [`NH_ST_W-1:0] cpl_status,
    output reg busy,
    output reg progress,
    input wire abort_req,
    // Pipeline cycle request and grant
    output wire vcmd_pend,
    input wire vtok_inject,
    // A command is held or a token is in the pipeline (quiesce)
    output wire vcmd_active,
    // Parameter poison events of nh_vec_param
    input wire pflt_valid,
    input wire [7:0] pflt_job,
    input wire [`NH_FLT_INFO_W-1:0] pflt_info,
    // Fault event port of the vector unit
    output reg flt_valid,
    output reg [`NH_FLT_W-1:0] flt_src,
    output reg [7:0] flt_job,
    output reg [`NH_FLT_INFO_W-1:0] flt_info
);

  // Fault detail of a VECTOR command: queue slot above the opcode
  localparam integer VDET_W = TAG_W + `NH_OP_W;
  // Accepted and uncompleted commands: at most one held and the tokens in the
  // stages, one per two cycles at most
  localparam integer VCNT_W = $clog2(STAGES + 2);
  localparam [VCNT_W-1:0] VCNT_ONE = 1;

  generate
    if (TAG_W < 1 || STAGES < 1 || VDET_W > `NH_FLT_INFO_W) begin : g_param_check
      $fatal(1, "nh_vec_cmd: illegal TAG_W or STAGES");
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Held command
  // -------------------------------------------------------------------------
  reg vcmd_pend_reg;
  reg vcmd_pend_next;
  reg [7:0] vcmd_job_reg;
  reg [VDET_W-1:0] vcmd_vdet_reg;
  wire cmd_accept = cmd_valid && cmd_ready && !abort_req;
  wire vtok_grant = vtok_inject && vcmd_pend_reg && !abort_req;

  always @* begin
    vcmd_pend_next = cmd_accept || (vcmd_pend_reg && !vtok_grant);
    if (abort_req) begin
      vcmd_pend_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vcmd_pend_reg <= 1'b0;
      cmd_ready <= 1'b0;
    end else begin
      vcmd_pend_reg <= vcmd_pend_next;
      cmd_ready <= !abort_req && !vcmd_pend_next;
    end
  end

  always @(posedge clk) begin
    if (cmd_accept) begin
      vcmd_job_reg <= cmd_desc[`NH_HDR_JOB];
      vcmd_vdet_reg <= {cmd_tag, cmd_desc[`NH_HDR_OPCODE]};
    end
  end

  assign vcmd_pend = vcmd_pend_reg;

  // -------------------------------------------------------------------------
  // Token delay line, aligned with the pipeline's stage registers
  // -------------------------------------------------------------------------
  reg [STAGES:1] tok_valid_reg;
  reg [7:0] tok_job_reg[1:STAGES];
  reg [VDET_W-1:0] tok_vdet_reg[1:STAGES];
  integer st;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      tok_valid_reg <= {STAGES{1'b0}};
    end else begin
      tok_valid_reg <= {tok_valid_reg[STAGES-1:1], vtok_grant};
    end
  end

  always @(posedge clk) begin
    if (vtok_grant) begin
      tok_job_reg[1] <= vcmd_job_reg;
      tok_vdet_reg[1] <= vcmd_vdet_reg;
    end
    for (st = 2; st <= STAGES; st = st + 1) begin
      if (tok_valid_reg[st-1]) begin
        tok_job_reg[st] <= tok_job_reg[st-1];
        tok_vdet_reg[st] <= tok_vdet_reg[st-1];
      end
    end
  end

  // Stage 6: the token completes
  wire vtok_done = tok_valid_reg[STAGES] && !abort_req;
  wire [7:0] done_job = tok_job_reg[STAGES];
  wire [VDET_W-1:0] done_vdet = tok_vdet_reg[STAGES];

  assign vcmd_active = vcmd_pend_reg || (|tok_valid_reg);

  // -------------------------------------------------------------------------
  // Completion, busy and progress
  // -------------------------------------------------------------------------
  reg [VCNT_W-1:0] vcnt_reg;
  reg [VCNT_W-1:0] vcnt_next;

  always @* begin
    vcnt_next = vcnt_reg;
    if (cmd_accept && !vtok_done) begin
      vcnt_next = vcnt_reg + VCNT_ONE;
    end else if (vtok_done && !cmd_accept) begin
      vcnt_next = vcnt_reg - VCNT_ONE;
    end
    if (abort_req) begin
      vcnt_next = {VCNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vcnt_reg <= {VCNT_W{1'b0}};
      busy <= 1'b0;
      cpl_valid <= 1'b0;
      progress <= 1'b0;
    end else begin
      vcnt_reg <= vcnt_next;
      busy <= vcnt_next != {VCNT_W{1'b0}};
      cpl_valid <= vtok_done;
      progress <= vtok_done;
    end
  end

  // The only VECTOR completion status of this release
  assign cpl_status = `NH_ST_NO_ENGINE;

  // -------------------------------------------------------------------------
  // Fault events: parameter poison first; a descriptor fault that meets one
  // is held for one cycle. Tokens complete at least two cycles apart and
  // poison events are at least NH_SPAD_RD_LAT cycles apart, so the holding
  // register never needs a second entry.
  // -------------------------------------------------------------------------
  reg vflt_pend_reg;
  reg vflt_pend_next;
  reg [7:0] vflt_job_reg;
  reg [VDET_W-1:0] vflt_vdet_reg;
  reg flt_valid_next;
  reg [`NH_FLT_W-1:0] flt_src_next;
  reg [7:0] flt_job_next;
  reg [`NH_FLT_INFO_W-1:0] flt_info_next;

  always @* begin
    flt_valid_next = 1'b0;
    flt_src_next = `NH_FLT_DESC;
    flt_job_next = done_job;
    flt_info_next = {{(`NH_FLT_INFO_W - VDET_W) {1'b0}}, done_vdet};
    vflt_pend_next = vflt_pend_reg;
    if (pflt_valid) begin
      flt_valid_next = 1'b1;
      flt_src_next = `NH_FLT_POISON;
      flt_job_next = pflt_job;
      flt_info_next = pflt_info;
      vflt_pend_next = vflt_pend_reg || vtok_done;
    end else if (vflt_pend_reg) begin
      flt_valid_next = 1'b1;
      flt_job_next = vflt_job_reg;
      flt_info_next = {{(`NH_FLT_INFO_W - VDET_W) {1'b0}}, vflt_vdet_reg};
      vflt_pend_next = vtok_done;
    end else if (vtok_done) begin
      flt_valid_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flt_valid <= 1'b0;
      vflt_pend_reg <= 1'b0;
    end else begin
      flt_valid <= flt_valid_next;
      vflt_pend_reg <= vflt_pend_next;
    end
  end

  always @(posedge clk) begin
    if (flt_valid_next) begin
      flt_src <= flt_src_next;
      flt_job <= flt_job_next;
      flt_info <= flt_info_next;
    end
  end

  always @(posedge clk) begin
    if (vtok_done) begin
      vflt_job_reg <= done_job;
      vflt_vdet_reg <= done_vdet;
    end
  end

endmodule

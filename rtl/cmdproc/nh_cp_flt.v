// nh_cp_flt: fault event port of the command processor.
// Sources: the issue stage (DESC, CMDQ_PARITY; at most one per cycle),
// semaphore overflow (DESC, info = mask of semaphores), and the job
// controller (SW_ABORT, DEADLINE, FETCH, QUIESCE, CPL_WRITE; each at most
// once per job or abort). Each source has a pending register; one event
// per cycle leaves through the registered flt_* outputs in fixed priority
// (issue stage first, so it never waits; overflow masks merge while
// pending), so no event is lost. Descriptor events carry the descriptor
// address RING_BASE + 64 * index, computed in the output stage.
// boundary_ok is high when nothing is pending or arriving and
// FLT_ABORT_WINDOW cycles passed since the last event left.
// Latency: source pulse to flt_valid 2 cycles when not delayed by
// priority. flt_valid is a pulse; the fault manager accepts every cycle.
`include "nh_defs.vh"

module nh_cp_flt #(
    parameter integer FLT_ABORT_WINDOW = 8
) (
    // Clock and reset
    input  wire                          clk,
    input  wire                          rst,
    // Ring bases (descriptor addresses)
    input  wire [  2*`NH_AXI_ADDR_W-1:0] ring_base,
    // Issue stage event
    input  wire                          s2_valid,
    input  wire [         `NH_FLT_W-1:0] s2_src,
    input  wire [                   7:0] s2_job,
    input  wire                          s2_ring,
    input  wire [                  15:0] s2_idx,
    // Semaphore overflow
    input  wire                          ovf_valid,
    input  wire [                  15:0] ovf_mask,
    // Job controller events
    input  wire [                   7:0] job_id,
    input  wire                          sw_abort,
    input  wire                          deadline,
    input  wire                          fetch,
    input  wire [    `NH_AXI_ADDR_W-1:0] fetch_addr,
    input  wire                          quiesce,
    input  wire [                  15:0] quiesce_info,
    input  wire                          cpl_write,
    input  wire [    `NH_AXI_ADDR_W-1:0] rec_addr,
    // Fault event port
    output wire                          flt_valid,
    output wire [         `NH_FLT_W-1:0] flt_src,
    output wire [                   7:0] flt_job,
    output wire [ `NH_FLT_INFO_W-1:0] flt_info,
    // Quiet: no own event pending or recent
    output wire                          boundary_ok
);

  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer IW = `NH_FLT_INFO_W;
  localparam [7:0] WIN = FLT_ABORT_WINDOW[7:0];
  // Pending sources in output priority order
  localparam integer P_S2 = 0;
  localparam integer P_FE = 1;
  localparam integer P_CW = 2;
  localparam integer P_DL = 3;
  localparam integer P_SW = 4;
  localparam integer P_QS = 5;
  localparam integer P_OV = 6;
  localparam integer NP = 7;

  generate
    if (FLT_ABORT_WINDOW < 2 || FLT_ABORT_WINDOW > 255) begin : g_bad_window
      $fatal(1, "nh_cp_flt: FLT_ABORT_WINDOW must be 2..255");
    end
  endgenerate

  // ---------------------------------------------------------------------
  // Pending registers
  // ---------------------------------------------------------------------
  reg [NP-1:0] pend_reg;
  reg [NP-1:0] pend_next;
  reg [7:0] job_reg[0:NP-1];
  reg [`NH_FLT_W-1:0] s2_src_reg;
  reg s2_ring_reg;
  reg [15:0] s2_idx_reg;
  reg [15:0] ovf_mask_reg;
  reg [15:0] ovf_mask_next;
  reg [AW-1:0] fe_addr_reg;
  reg [AW-1:0] cw_addr_reg;
  reg [15:0] qs_info_reg;

  wire [NP-1:0] set;
  assign set[P_S2] = s2_valid;
  assign set[P_FE] = fetch;
  assign set[P_CW] = cpl_write;
  assign set[P_DL] = deadline;
  assign set[P_SW] = sw_abort;
  assign set[P_QS] = quiesce;
  assign set[P_OV] = ovf_valid;

  // Output selection: lowest pending index
  wire [NP-1:0] sel = pend_reg & (~pend_reg + {{(NP - 1) {1'b0}}, 1'b1});
  wire any = |pend_reg;

  always @* begin
    pend_next = (pend_reg & ~sel) | set;
    ovf_mask_next = sel[P_OV] ? 16'd0 : ovf_mask_reg;
    if (ovf_valid) begin
      ovf_mask_next = ovf_mask_next | ovf_mask;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      pend_reg <= {NP{1'b0}};
      ovf_mask_reg <= 16'd0;
    end else begin
      pend_reg <= pend_next;
      ovf_mask_reg <= ovf_mask_next;
    end
  end

  // Payloads (datapath, loaded with the event)
  genvar g;
  generate
    for (g = 0; g < NP; g = g + 1) begin : g_job
      always @(posedge clk) begin
        if (g == P_S2 && set[g]) begin
          job_reg[g] <= s2_job;
        end else if (set[g]) begin
          job_reg[g] <= job_id;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (s2_valid) begin
      s2_src_reg <= s2_src;
      s2_ring_reg <= s2_ring;
      s2_idx_reg <= s2_idx;
    end
    if (fetch) begin
      fe_addr_reg <= fetch_addr;
    end
    if (cpl_write) begin
      cw_addr_reg <= rec_addr;
    end
    if (quiesce) begin
      qs_info_reg <= quiesce_info;
    end
  end

  // ---------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------
  wire [AW-1:0] s2_base = s2_ring_reg ? ring_base[2*AW-1:AW] : ring_base[AW-1:0];
  wire [AW-1:0] s2_addr = s2_base + {{(AW - 22) {1'b0}}, s2_idx_reg, 6'b000000};

  reg [`NH_FLT_W-1:0] src_sel;
  reg [7:0] job_sel;
  reg [IW-1:0] info_sel;
  integer k;
  always @* begin
    src_sel = `NH_FLT_DESC;
    info_sel = {IW{1'b0}};
    job_sel = 8'd0;
    for (k = 0; k < NP; k = k + 1) if (sel[k]) job_sel = job_reg[k];
    case (1'b1)
      sel[P_S2]: begin
        src_sel = s2_src_reg;
        info_sel = s2_addr;
      end
      sel[P_FE]: begin
        src_sel = `NH_FLT_FETCH;
        info_sel = fe_addr_reg;
      end
      sel[P_CW]: begin
        src_sel = `NH_FLT_CPL_WRITE;
        info_sel = cw_addr_reg;
      end
      sel[P_DL]: src_sel = `NH_FLT_DEADLINE;
      sel[P_SW]: src_sel = `NH_FLT_SW_ABORT;
      sel[P_QS]: begin
        src_sel = `NH_FLT_QUIESCE;
        info_sel = {{(IW - 16) {1'b0}}, qs_info_reg};
      end
      default: begin
        src_sel = `NH_FLT_DESC;
        info_sel = {{(IW - 16) {1'b0}}, ovf_mask_reg};
      end
    endcase
  end

  reg vld_reg;
  reg [`NH_FLT_W-1:0] src_reg;
  reg [7:0] job_out_reg;
  reg [IW-1:0] info_reg;
  reg [7:0] quiet_reg;
  reg [7:0] quiet_next;

  always @* begin
    quiet_next = (quiet_reg != 8'd0) ? quiet_reg - 8'd1 : 8'd0;
    if (any) begin
      quiet_next = WIN;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      vld_reg <= 1'b0;
      quiet_reg <= 8'd0;
    end else begin
      vld_reg <= any;
      quiet_reg <= quiet_next;
    end
  end

  always @(posedge clk) begin
    if (any) begin
      src_reg <= src_sel;
      job_out_reg <= job_sel;
      info_reg <= info_sel;
    end
  end

  assign flt_valid = vld_reg;
  assign flt_src = src_reg;
  assign flt_job = job_out_reg;
  assign flt_info = info_reg;
  assign boundary_ok = ~any & ~(|set) & ~vld_reg & (quiet_reg == 8'd0);

endmodule

// nh_attn_many_rw: row walker of the MANY refetch queue. Walks the flagged
// rows of the pairs in walk order (pairs ascending, rows ascending within a
// pair) for one refetch stage (LA, R1, P2R or PVR), one row at a time: it
// waits at pair j until the pair's flags are final (fin_j above j), skips a
// pair without flags in one cycle, else scans the pair's rows one per cycle
// from row 0 and stops at each flagged row (valid) until the row is taken.
// Two offsets follow the row by adding their per-row steps (no multiply):
// off0 and off1 start at init0 and init1 for row 0 of a pair. Latency: a
// row is valid the cycle after the scan reaches it. Handshakes: take only
// while valid. leave pulses for one cycle as the walker moves past a pair.
// The offsets are scratchpad byte addresses or offsets inside the work
// area, SA_W bits (zero-extended to 32). Abort and command start: clear
// returns it to pair 0, waiting.
`include "nh_defs.vh"

module nh_attn_many_rw #(
    parameter integer QB   = 32,
    // Scratchpad byte address width, the scratchpad's end included
    parameter integer SA_W = 20
) (
    // Clock, reset, clear at a command start or an abort
    input  wire          clk,
    input  wire          rst,
    input  wire          clear,
    // Flags: pairs below fin_j have final flags; f_mask and qb are those of
    // pair j (its slot), the rows of its block
    input  wire [  15:0] fin_j,
    input  wire [QB-1:0] f_mask,
    input  wire [   5:0] qb,
    // Offsets of row 0 of pair j and their steps per row
    input  wire [  31:0] init0,
    input  wire [  31:0] init1,
    input  wire [  31:0] step0,
    input  wire [  31:0] step1,
    // Row taken by the scheduler
    input  wire          take,
    // Current flagged row
    output wire          valid,
    output wire [  15:0] j,
    output wire [   5:0] r,
    output wire [  31:0] off0,
    output wire [  31:0] off1,
    output wire          leave
);

  localparam integer QBL = $clog2(QB);

  generate
    if ((1 << QBL) != QB || QB > 32 || QB < 4 || SA_W > 31 || SA_W < 8) begin : g_check_params
      $fatal(1, "nh_attn_many_rw: blocks of 4..32 rows, a power of two; SA_W 8..31");
    end
  endgenerate

  localparam [1:0] W_WAIT = 2'd0;
  localparam [1:0] W_SCAN = 2'd1;
  localparam [1:0] W_STOP = 2'd2;

  reg [1:0] st_reg;
  reg [15:0] j_reg;
  reg [5:0] r_reg;
  reg [SA_W-1:0] off0_reg;
  reg [SA_W-1:0] off1_reg;

  wire final_j = (fin_j > j_reg);
  wire no_flags = (f_mask == {QB{1'b0}});
  wire past_end = (r_reg >= qb);
  wire [QBL-1:0] r_idx = r_reg[QBL-1:0];
  wire row_flag = f_mask[r_idx];
  wire step_row = ((st_reg == W_SCAN) & ~past_end & ~row_flag) | ((st_reg == W_STOP) & take);
  wire move_on = ((st_reg == W_WAIT) & final_j & no_flags) | ((st_reg == W_SCAN) & past_end);

  assign valid = (st_reg == W_STOP);
  assign j = j_reg;
  assign r = r_reg;
  assign off0 = {{(32 - SA_W) {1'b0}}, off0_reg};
  assign off1 = {{(32 - SA_W) {1'b0}}, off1_reg};
  assign leave = move_on;

  // Walk state: wait for the pair's flags, scan its rows, stop at a flagged
  // row; a pair without flags is passed at once.
  always @(posedge clk) begin
    if (rst || clear) begin
      st_reg <= W_WAIT;
      j_reg <= 16'd0;
    end else begin
      if (move_on) begin
        j_reg <= j_reg + 16'd1;
      end
      case (st_reg)
        W_WAIT: if (final_j && !no_flags) st_reg <= W_SCAN;
        W_SCAN: begin
          if (past_end) st_reg <= W_WAIT;
          else if (row_flag) st_reg <= W_STOP;
        end
        W_STOP: if (take) st_reg <= W_SCAN;
        default: st_reg <= W_WAIT;
      endcase
    end
  end

  // Row and offsets: row 0 of a pair when the scan starts, one row further
  // per step.
  always @(posedge clk) begin
    if (st_reg == W_WAIT) begin
      r_reg <= 6'd0;
      off0_reg <= init0[SA_W-1:0];
      off1_reg <= init1[SA_W-1:0];
    end else if (step_row) begin
      r_reg <= r_reg + 6'd1;
      off0_reg <= off0_reg + step0[SA_W-1:0];
      off1_reg <= off1_reg + step1[SA_W-1:0];
    end
  end

  // Offsets and steps above the scratchpad's address range
  wire unused_hi = ^{init0[31:SA_W], init1[31:SA_W], step0[31:SA_W], step1[31:SA_W]};

endmodule

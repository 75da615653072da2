// nh_dma_tmr: per-burst response timer of one AXI ID pool.
// Function: each ID is stamped with the cycle count when its AR or AW
// handshakes; a scan pointer visits one ID per cycle and reports an ID whose
// elapsed time has reached timeout (cycles; 0 disables) while it is
// eligible (stamped, not yet answered, not yet reported). The scan bounds
// the detection to at most N + 3 cycles after the limit.
// Latency: stage 1 reads the stamp of the scanned ID, stage 2 compares, the
// report is registered: exp_valid rises 3 cycles after the scan reaches the
// ID. The caller ignores a report whose ID is no longer eligible.
// Handshakes: exp_valid is a pulse; stamp_valid is a pulse with stamp_id.
// A stamp of the scanned ID in stage 1 or stage 2 cancels its report, so a
// reused ID is never judged by its previous stamp.
`include "nh_defs.vh"
module nh_dma_tmr #(
    parameter integer N    = 17,
    parameter integer ID_W = 5
) (
    // Clock and reset
    input  wire            clk,
    input  wire            rst,
    // Time base and limit
    input  wire [    31:0] now,
    input  wire [    31:0] timeout,
    // Stamp at the address handshake
    input  wire            stamp_valid,
    input  wire [ID_W-1:0] stamp_id,
    // IDs waiting for their response and not yet reported
    input  wire [   N-1:0] eligible,
    // Expiry report
    output wire            exp_valid,
    output wire [ID_W-1:0] exp_id
);
  localparam integer LAST_I = N - 1;
  localparam [ID_W-1:0] ID_LAST = LAST_I[ID_W-1:0];
  localparam integer TIME_W = 32;
  generate
    if (N < 1 || (1 << ID_W) < N) begin : g_check_params
      $fatal(1, "nh_dma_tmr: ID_W too narrow for N");
    end
  endgenerate

  reg  [TIME_W-1:0] stamp_reg     [0:N-1];
  reg  [  ID_W-1:0] scan_ptr_reg;
  reg  [  ID_W-1:0] scan_ptr_next;
  reg  [TIME_W-1:0] s1_stamp_reg;
  reg  [  ID_W-1:0] s1_id_reg;
  reg               s1_kill_reg;
  reg               s1_kill_next;
  reg               exp_valid_reg;
  reg               exp_valid_next;
  reg  [  ID_W-1:0] exp_id_reg;
  wire [TIME_W-1:0] elapsed;

  always @(posedge clk) begin
    if (stamp_valid) begin
      stamp_reg[stamp_id] <= now;
    end
  end

  always @* begin
    scan_ptr_next = (scan_ptr_reg == ID_LAST) ? {ID_W{1'b0}} : scan_ptr_reg + 1'b1;
  end

  always @(posedge clk) begin
    if (rst) begin
      scan_ptr_reg <= {ID_W{1'b0}};
    end else begin
      scan_ptr_reg <= scan_ptr_next;
    end
  end

  // Stage 1: stamp of the scanned ID; a stamp in this cycle cancels it.
  always @* begin
    s1_kill_next = stamp_valid && (stamp_id == scan_ptr_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      s1_kill_reg <= 1'b1;
    end else begin
      s1_kill_reg <= s1_kill_next;
    end
  end

  always @(posedge clk) begin
    s1_stamp_reg <= stamp_reg[scan_ptr_reg];
    s1_id_reg    <= scan_ptr_reg;
  end

  // Stage 2: compare; a stamp of the same ID in this cycle also cancels.
  assign elapsed = now - s1_stamp_reg;

  always @* begin
    exp_valid_next = (timeout != {TIME_W{1'b0}}) && !s1_kill_reg &&
        !(stamp_valid && (stamp_id == s1_id_reg)) && eligible[s1_id_reg] &&
        (elapsed >= timeout);
  end

  always @(posedge clk) begin
    if (rst) begin
      exp_valid_reg <= 1'b0;
    end else begin
      exp_valid_reg <= exp_valid_next;
    end
  end

  always @(posedge clk) begin
    exp_id_reg <= s1_id_reg;
  end

  assign exp_valid = exp_valid_reg;
  assign exp_id    = exp_id_reg;
endmodule

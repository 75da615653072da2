// nh_accum: drain control of the accumulator banks of nh_mac_array.
// Function: takes the array's tile completions (in tile order, banks
// alternating from bank 0), shifts each finished bank out toward row 0 as
// ARRAY_ROWS*ARRAY_COLS/VEC_LANES vectors of VEC_LANES INT32 sums in row
// order, queues them in an output FIFO and returns one bank credit to the
// operand sequencer when the tile's last vector has left the array. The
// drain side of the checksum unit sums every vector as it leaves the array
// (a pipelined adder tree, one 32-bit adder per stage) and the tile's
// vectors modulo 2^32, and hands the tile's sum to the operand sequencer.
// Latency: the first shift is decided in the cycle after tile_done and
// applied one cycle later; one vector per cycle while the FIFO has room;
// dr_valid rises the cycle after a vector enters the FIFO; dr_sum_valid
// pulses log2(VEC_LANES) + 2 cycles after the tile's last vector.
// Handshakes: dr_valid/dr_ready toward the vector unit. Back-pressure never
// reaches the array: shifts are issued against a count of free FIFO entries
// (a credit loop through registers), never from dr_ready directly.
// Abort: drops the queued vectors and pending tiles, ignores completions and
// raises quiesced once the array has had time to empty.
`include "nh_defs.vh"

module nh_accum #(
    parameter integer ARRAY_ROWS = 32,
    parameter integer ARRAY_COLS = 16,
    parameter integer VEC_LANES  = 32
) (
    // Clock and reset
    input  wire                                 clk,
    input  wire                                 rst,
    // Abort (engine issue port)
    input  wire                                 abort_req,
    output wire                                 quiesced,
    // Array: tile completion and drain shift chain
    input  wire                                 tile_done,
    input  wire                                 tile_done_bank,
    output wire [               ARRAY_COLS-1:0] arr_dr_shift,
    output wire                                 arr_dr_bank,
    input  wire [             VEC_LANES*32-1:0] arr_dr_data,
    // Bank credit to the operand sequencer: pulse, one bank drained
    output wire                                 credit_ret,
    // Drain to the vector unit
    output wire                                 dr_valid,
    input  wire                                 dr_ready,
    output wire [             VEC_LANES*32-1:0] dr_data,
    output wire [$clog2(ARRAY_ROWS)-1:0]        dr_row0,
    output wire                                 dr_last,
    // Drained sum of each tile, modulo 2^32, to the checksum compare
    output wire                                 dr_sum_valid,
    output wire [                         31:0] dr_sum
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer DR_ROWS = VEC_LANES / ARRAY_COLS;
  localparam integer ROW_W = $clog2(ARRAY_ROWS);
  localparam integer DATA_W = VEC_LANES * 32;
  localparam integer FIFO_W = DATA_W + ROW_W + 1;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FREE_W = $clog2(FIFO_DEPTH + 1);
  localparam integer FLUSH_CYCLES = ARRAY_ROWS + ARRAY_COLS + 8;
  localparam integer FLUSH_W = $clog2(FLUSH_CYCLES + 1);
  localparam integer ROW_LAST_I = ROWS - DR_ROWS;
  localparam [ROW_W-1:0] ROW_STEP = DR_ROWS[ROW_W-1:0];
  localparam [ROW_W-1:0] ROW_LAST = ROW_LAST_I[ROW_W-1:0];
  localparam [FREE_W-1:0] FREE_ALL = FIFO_DEPTH[FREE_W-1:0];
  localparam [FLUSH_W-1:0] FLUSH_LOAD = FLUSH_CYCLES[FLUSH_W-1:0];

  generate
    if (ARRAY_ROWS < 4 || ARRAY_COLS < 4 || VEC_LANES < ARRAY_COLS ||
        (VEC_LANES % ARRAY_COLS) != 0 || (ARRAY_ROWS % DR_ROWS) != 0 ||
        DR_ROWS >= ARRAY_ROWS) begin : g_check_params
      $fatal(1, "nh_accum: VEC_LANES must be a multiple of ARRAY_COLS dividing the array");
    end
  endgenerate

  // Shift issue: tiles waiting to be shifted out (at most two, one per bank)
  reg  [          1:0] iss_pend_reg;
  reg  [          1:0] iss_pend_next;
  reg  [    ROW_W-1:0] iss_row_reg;
  reg  [    ROW_W-1:0] iss_row_next;
  reg                  iss_bank_reg;
  reg                  iss_bank_next;
  reg  [   FREE_W-1:0] free_reg;
  reg  [   FREE_W-1:0] free_next;
  reg                  shift_next;
  reg  [     COLS-1:0] shift_reg;
  reg                  shift_bank_reg;
  // Push labelling: row of the vector that the applied shift captures
  reg  [    ROW_W-1:0] push_row_reg;
  reg  [    ROW_W-1:0] push_row_next;
  reg                  credit_reg;
  reg                  credit_next;
  // Abort flush
  reg  [  FLUSH_W-1:0] flush_cnt_reg;
  reg  [  FLUSH_W-1:0] flush_cnt_next;
  reg                  quiesced_reg;
  wire                 done_in;
  wire                 push;
  wire                 push_last;
  wire                 pop;
  wire                 fifo_rst;
  wire                 fifo_s_ready;
  wire [   FIFO_W-1:0] fifo_m_data;
  wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  assign done_in   = tile_done & ~abort_req;
  assign push      = shift_reg[0];
  assign push_last = push & (push_row_reg == ROW_LAST);
  assign pop       = dr_valid & dr_ready;
  assign fifo_rst  = rst | abort_req;

  // Issue one shift per cycle while a finished tile waits and a FIFO entry
  // is free; the free count is reserved at issue and returned at pop.
  always @* begin
    shift_next = (iss_pend_reg != 2'd0) && (free_reg != {FREE_W{1'b0}}) && !abort_req;
  end

  always @* begin
    iss_row_next  = iss_row_reg;
    iss_bank_next = iss_bank_reg;
    if (shift_next) begin
      if (iss_row_reg == ROW_LAST) begin
        iss_row_next  = {ROW_W{1'b0}};
        iss_bank_next = ~iss_bank_reg;
      end else begin
        iss_row_next = iss_row_reg + ROW_STEP;
      end
    end
  end

  always @* begin
    iss_pend_next = iss_pend_reg;
    if (done_in && !(shift_next && iss_row_reg == ROW_LAST)) begin
      iss_pend_next = iss_pend_reg + 2'd1;
    end else if (!done_in && shift_next && iss_row_reg == ROW_LAST) begin
      iss_pend_next = iss_pend_reg - 2'd1;
    end
  end

  always @* begin
    free_next = free_reg;
    if (shift_next && !pop) begin
      free_next = free_reg - 1'b1;
    end else if (!shift_next && pop) begin
      free_next = free_reg + 1'b1;
    end
  end

  always @* begin
    push_row_next = push_row_reg;
    if (push) begin
      push_row_next = push_last ? {ROW_W{1'b0}} : push_row_reg + ROW_STEP;
    end
  end

  always @* begin
    credit_next = push_last;
  end

  always @* begin
    flush_cnt_next = flush_cnt_reg;
    if (!abort_req) begin
      flush_cnt_next = FLUSH_LOAD;
    end else if (flush_cnt_reg != {FLUSH_W{1'b0}}) begin
      flush_cnt_next = flush_cnt_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      iss_pend_reg <= 2'd0;
      iss_row_reg  <= {ROW_W{1'b0}};
      iss_bank_reg <= 1'b0;
      free_reg     <= FREE_ALL;
      shift_reg    <= {COLS{1'b0}};
      push_row_reg <= {ROW_W{1'b0}};
      credit_reg   <= 1'b0;
    end else begin
      iss_pend_reg <= iss_pend_next;
      iss_row_reg  <= iss_row_next;
      iss_bank_reg <= iss_bank_next;
      free_reg     <= free_next;
      shift_reg    <= {COLS{shift_next}};
      push_row_reg <= push_row_next;
      credit_reg   <= credit_next;
    end
  end

  // The bank select travels with the shift it belongs to.
  always @(posedge clk) begin
    if (shift_next) begin
      shift_bank_reg <= iss_bank_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flush_cnt_reg <= FLUSH_LOAD;
      quiesced_reg  <= 1'b0;
    end else begin
      flush_cnt_reg <= flush_cnt_next;
      quiesced_reg  <= abort_req && (flush_cnt_reg == {FLUSH_W{1'b0}});
    end
  end

  // Output FIFO: the applied shift captures rows 0..DR_ROWS-1 of the bank.
  nh_fifo_flop #(
      .W    (FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_dr_fifo (
      .clk    (clk),
      .rst    (fifo_rst),
      .s_valid(push),
      .s_ready(fifo_s_ready),
      .s_data ({push_last, push_row_reg, arr_dr_data}),
      .m_valid(dr_valid),
      .m_ready(dr_ready),
      .m_data (fifo_m_data),
      .count  (fifo_count)
  );

  // -------------------------------------------------------------------------
  // Drain side of the checksum: the sum of each vector as it leaves the
  // array (the vector the FIFO takes), then of the tile's vectors. The
  // sum does not depend on the row order of the vectors.
  // -------------------------------------------------------------------------
  wire        vs_valid;
  wire [31:0] vs_sum;
  wire [ 1:0] vs_tag;
  wire        vs_first;
  wire        vs_last;
  reg  [31:0] tsum_reg;
  reg  [31:0] tsum_next;
  reg         dsum_valid_reg;
  reg  [31:0] dsum_reg;

  nh_csum_tree #(
      .N     (VEC_LANES),
      .W_IN  (32),
      .W_OUT (32),
      .SIGNED(0),
      .LPS   (1),
      .TAG_W (2)
  ) u_vsum (
      .clk      (clk),
      .rst      (rst),
      .flush    (abort_req),
      .in_valid (push & ~abort_req),
      .in_data  (arr_dr_data),
      .in_tag   ({push_row_reg == {ROW_W{1'b0}}, push_last}),
      .out_valid(vs_valid),
      .out_sum  (vs_sum),
      .out_tag  (vs_tag)
  );

  assign {vs_first, vs_last} = vs_tag;

  always @* begin
    tsum_next = (vs_first ? 32'd0 : tsum_reg) + vs_sum;
  end

  always @(posedge clk) begin
    if (vs_valid) begin
      tsum_reg <= tsum_next;
    end
  end

  always @(posedge clk) begin
    if (rst || abort_req) begin
      dsum_valid_reg <= 1'b0;
    end else begin
      dsum_valid_reg <= vs_valid & vs_last;
    end
  end

  always @(posedge clk) begin
    if (vs_valid && vs_last) begin
      dsum_reg <= tsum_next;
    end
  end

  assign dr_sum_valid = dsum_valid_reg;
  assign dr_sum       = dsum_reg;

  assign arr_dr_shift = shift_reg;
  assign arr_dr_bank  = shift_bank_reg;
  assign credit_ret   = credit_reg;
  assign quiesced     = quiesced_reg;
  assign dr_data      = fifo_m_data[DATA_W-1:0];
  assign dr_row0      = fifo_m_data[DATA_W+:ROW_W];
  assign dr_last      = fifo_m_data[FIFO_W-1];

  // The bank order is implied (banks alternate from 0 after reset or abort);
  // the checker compares tile_done_bank with it. The FIFO never refuses a
  // push (credits), which the checker also asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = tile_done_bank ^ fifo_s_ready ^ (^fifo_count);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

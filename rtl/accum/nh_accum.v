// nh_accum: drain control of the accumulator banks of nh_mac_array.
// Function: takes the array's tile completions (in tile order, banks
// alternating from bank 0), shifts each finished bank out toward row 0 as
// ARRAY_ROWS*ARRAY_COLS/VEC_LANES vectors of VEC_LANES sums in row order into
// an output FIFO, and returns a bank credit once the tile's last step is
// applied. BF16 tiles (tile_done_fp): one FP32 adder per lane forms fl(E + O)
// of the registered partial sums, pushed with dr_fp four cycles after the
// step; a step of the other format waits until the FP32 path is empty. INT4
// tiles: the lower half of the columns, then (wide) the upper half, each as
// an ordinary tile of interleaved E and O sums. The checksum's drain side
// sums each pushed vector (adder tree) and the tile's vectors modulo 2^32.
// Latency: a shift is decided the cycle after tile_done, applied one later;
// one vector per cycle while the FIFO has room;
// dr_valid rises the cycle after a vector enters the FIFO; dr_sum_valid
// pulses log2(VEC_LANES) + 2 cycles after the tile's last vector.
// Handshakes: dr_valid/dr_ready toward the vector unit. Back-pressure never
// reaches the array: shifts are issued against a count of free FIFO entries
// (a credit loop through registers), never from dr_ready directly.
// Abort: drops queued vectors, pending tiles and the FP32 path, ignores
// completions and raises quiesced once the array has had time to empty.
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
    input  wire                                 tile_done_fp,
    input  wire                                 tile_done_i4,
    input  wire                                 tile_done_wide,
    output wire [               ARRAY_COLS-1:0] arr_dr_shift,
    output wire [               ARRAY_COLS-1:0] arr_dr_bank,
    input  wire [             VEC_LANES*32-1:0] arr_dr_data,
    input  wire [             VEC_LANES*32-1:0] arr_dr_data_odd,
    // Bank credit to the operand sequencer: pulse, one bank drained
    output wire                                 credit_ret,
    // Drain to the vector unit
    output wire                                 dr_valid,
    input  wire                                 dr_ready,
    output wire [             VEC_LANES*32-1:0] dr_data,
    output wire [$clog2(ARRAY_ROWS)-1:0]        dr_row0,
    output wire                                 dr_last,
    output wire                                 dr_fp,
    // Drained sum of each tile, modulo 2^32, to the checksum compare
    output wire                                 dr_sum_valid,
    output wire [                         31:0] dr_sum
);

  localparam integer ROWS = ARRAY_ROWS;
  localparam integer COLS = ARRAY_COLS;
  localparam integer DR_ROWS = VEC_LANES / ARRAY_COLS;
  localparam integer ROW_W = $clog2(ARRAY_ROWS);
  localparam integer DATA_W = VEC_LANES * 32;
  localparam integer FIFO_W = DATA_W + ROW_W + 2;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FREE_W = $clog2(FIFO_DEPTH + 1);
  // The array empties its skew and (BF16) its FP32 pipelines in this time.
  localparam integer FLUSH_CYCLES = ARRAY_ROWS + ARRAY_COLS + 12;
  // FP32 path: input register plus the adder's three registers; a step of
  // the other format waits FP_GAP cycles after the last BF16 step's issue.
  localparam integer FP_GAP = 5;
  localparam integer GAP_W = 3;
  localparam integer FLUSH_W = $clog2(FLUSH_CYCLES + 1);
  localparam integer ROW_LAST_I = ROWS - DR_ROWS;
  localparam [ROW_W-1:0] ROW_STEP = DR_ROWS[ROW_W-1:0];
  localparam [ROW_W-1:0] ROW_LAST = ROW_LAST_I[ROW_W-1:0];
  localparam [FREE_W-1:0] FREE_ALL = FIFO_DEPTH[FREE_W-1:0];
  localparam [FLUSH_W-1:0] FLUSH_LOAD = FLUSH_CYCLES[FLUSH_W-1:0];
  // INT4: the columns of each half of a tile (lower half: columns below
  // ARRAY_COLS/2, channels n0 .. n0 + ARRAY_COLS - 1)
  localparam integer HALF = ARRAY_COLS / 2;
  localparam [COLS-1:0] COLS_LO = {{HALF{1'b0}}, {HALF{1'b1}}};
  localparam [COLS-1:0] COLS_HI = {{HALF{1'b1}}, {HALF{1'b0}}};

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
  reg                  iss_half_reg;
  reg                  iss_half_next;
  wire                 iss_tlast;
  wire                 step_i4;
  wire                 step_wide;
  reg  [   FREE_W-1:0] free_reg;
  reg  [   FREE_W-1:0] free_next;
  reg                  shift_next;
  // One copy of the shift and of the bank select per column, each a flop
  // of its own (nh_dup_reg): a copy drives the bank clock-gate enables of
  // its column's accumulators and (bank) its words of the drained-vector
  // select, so no drain signal reaches the whole array from one flop.
  wire [     COLS-1:0] shift_q;
  wire [     COLS-1:0] shift_bank_q;
  reg                  shift_fp_reg;
  // The applied step: valid (control), and its INT4 half and tile end
  reg                  applied_reg;
  reg                  shift_i4_reg;
  reg                  shift_half_reg;
  reg                  shift_tlast_reg;
  reg  [          1:0] bank_fp_reg;
  reg  [          1:0] bank_i4_reg;
  reg  [          1:0] bank_wide_reg;
  reg                  last_fp_reg;
  reg  [    GAP_W-1:0] gap_reg;
  reg  [    GAP_W-1:0] gap_next;
  wire                 step_fp;
  wire                 fmt_ok;
  wire [     COLS-1:0] shift_cols;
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
  wire                 applied;
  wire                 applied_last;
  wire                 push;
  wire                 push_last;
  wire [    ROW_W-1:0] push_row;
  wire [   DATA_W-1:0] push_data;
  wire                 push_fp;
  wire                 push_cs_first;
  wire                 push_cs_last;
  reg  [   DATA_W-1:0] i4_vec;
  wire                 pop;
  wire                 fifo_rst;
  wire                 fifo_s_ready;
  wire [   FIFO_W-1:0] fifo_m_data;
  wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  assign done_in      = tile_done & ~abort_req;
  assign applied      = applied_reg;
  assign applied_last = applied & (push_row_reg == ROW_LAST);
  assign pop          = dr_valid & dr_ready;
  assign fifo_rst     = rst | abort_req;
  assign step_fp      = bank_fp_reg[iss_bank_reg];
  assign step_i4      = bank_i4_reg[iss_bank_reg];
  assign step_wide    = bank_wide_reg[iss_bank_reg];
  // The tile's last step: the last row of its only or its upper half
  assign iss_tlast    = (iss_row_reg == ROW_LAST) & (iss_half_reg | ~step_wide);
  assign fmt_ok       = (step_fp == last_fp_reg) | (gap_reg == {GAP_W{1'b0}});
  // An INT4 step shifts the columns of its half only; the other half holds.
  assign shift_cols   = ~step_i4 ? {COLS{1'b1}} : (iss_half_reg ? COLS_HI : COLS_LO);

  // Issue one shift per cycle while a finished tile waits and a FIFO entry
  // is free; the free count is reserved at issue and returned at pop. A
  // step of a new format waits until no BF16 vector is in the FP32 path.
  always @* begin
    shift_next = (iss_pend_reg != 2'd0) && (free_reg != {FREE_W{1'b0}}) && fmt_ok && !abort_req;
  end

  always @* begin
    gap_next = gap_reg;
    if (shift_next && step_fp) begin
      gap_next = FP_GAP[GAP_W-1:0];
    end else if (gap_reg != {GAP_W{1'b0}}) begin
      gap_next = gap_reg - 1'b1;
    end
  end

  always @* begin
    iss_row_next  = iss_row_reg;
    iss_bank_next = iss_bank_reg;
    iss_half_next = iss_half_reg;
    if (shift_next) begin
      if (iss_row_reg == ROW_LAST) begin
        iss_row_next  = {ROW_W{1'b0}};
        iss_bank_next = iss_tlast ? ~iss_bank_reg : iss_bank_reg;
        iss_half_next = ~iss_tlast;
      end else begin
        iss_row_next = iss_row_reg + ROW_STEP;
      end
    end
  end

  always @* begin
    iss_pend_next = iss_pend_reg;
    if (done_in && !(shift_next && iss_tlast)) begin
      iss_pend_next = iss_pend_reg + 2'd1;
    end else if (!done_in && shift_next && iss_tlast) begin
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
    if (applied) begin
      push_row_next = applied_last ? {ROW_W{1'b0}} : push_row_reg + ROW_STEP;
    end
  end

  // The bank is free once its last step has been applied in the array.
  always @* begin
    credit_next = applied & shift_tlast_reg;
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
      iss_half_reg <= 1'b0;
      free_reg     <= FREE_ALL;
      applied_reg  <= 1'b0;
      push_row_reg <= {ROW_W{1'b0}};
      credit_reg   <= 1'b0;
      last_fp_reg  <= 1'b0;
      gap_reg      <= {GAP_W{1'b0}};
    end else begin
      iss_pend_reg <= iss_pend_next;
      iss_row_reg  <= iss_row_next;
      iss_bank_reg <= iss_bank_next;
      iss_half_reg <= iss_half_next;
      free_reg     <= free_next;
      applied_reg  <= shift_next;
      push_row_reg <= push_row_next;
      credit_reg   <= credit_next;
      gap_reg      <= gap_next;
      if (shift_next) begin
        last_fp_reg <= step_fp;
      end
    end
  end

  // Per-column copies of the step (cleared by reset and abort, like the
  // other control registers) and of its bank (loaded with the step).
  nh_dup_reg #(
      .COPIES(COLS),
      .W     (1),
      .RESET (1)
  ) u_shift_cp (
      .clk(clk),
      .rst(rst | abort_req),
      .en (1'b1),
      .d  ({COLS{shift_next}} & shift_cols),
      .q  (shift_q)
  );

  nh_dup_reg #(
      .COPIES(COLS),
      .W     (1),
      .RESET (0)
  ) u_bank_cp (
      .clk(clk),
      .rst(1'b0),
      .en (shift_next),
      .d  ({COLS{iss_bank_reg}}),
      .q  (shift_bank_q)
  );

  // The bank select and format travel with the shift they belong to.
  always @(posedge clk) begin
    if (shift_next) begin
      shift_fp_reg    <= step_fp;
      shift_i4_reg    <= step_i4;
      shift_half_reg  <= iss_half_reg;
      shift_tlast_reg <= iss_tlast;
    end
  end

  // Format of the tile held in each bank, recorded at its completion.
  always @(posedge clk) begin
    if (rst) begin
      bank_fp_reg   <= 2'b00;
      bank_i4_reg   <= 2'b00;
      bank_wide_reg <= 2'b00;
    end else if (done_in) begin
      bank_fp_reg[tile_done_bank]   <= tile_done_fp;
      bank_i4_reg[tile_done_bank]   <= tile_done_i4;
      bank_wide_reg[tile_done_bank] <= tile_done_wide;
    end
  end

  // -------------------------------------------------------------------------
  // BF16 steps: register both partial sums of the applied step, then
  // fl(E + O) per lane; the row label and last flag travel alongside.
  // -------------------------------------------------------------------------
  localparam integer FPT_W = ROW_W + 1;
  reg               fin_valid_reg;
  reg  [DATA_W-1:0] fin_e_reg;
  reg  [DATA_W-1:0] fin_o_reg;
  reg  [ FPT_W-1:0] fin_tag_reg;
  wire [DATA_W-1:0] fp_sum;
  wire [VEC_LANES-1:0] fp_lane_valid;
  wire [ FPT_W-1:0] fp_tag;
  wire              fp_valid;

  always @(posedge clk) begin
    if (rst || abort_req) begin
      fin_valid_reg <= 1'b0;
    end else begin
      fin_valid_reg <= applied & shift_fp_reg;
    end
  end

  always @(posedge clk) begin
    if (applied && shift_fp_reg) begin
      fin_e_reg   <= arr_dr_data;
      fin_o_reg   <= arr_dr_data_odd;
      fin_tag_reg <= {applied_last, push_row_reg};
    end
  end

  genvar ln;
  generate
    for (ln = 0; ln < VEC_LANES; ln = ln + 1) begin : g_fp_lane
      if (ln == 0) begin : g_tagged
        nh_fp32_add #(
            .TAG_W(FPT_W)
        ) u_add (
            .clk      (clk),
            .rst      (rst | abort_req),
            .in_valid (fin_valid_reg),
            .in_a     (fin_e_reg[0+:32]),
            .in_b     (fin_o_reg[0+:32]),
            .in_tag   (fin_tag_reg),
            .out_valid(fp_lane_valid[0]),
            .out_sum  (fp_sum[0+:32]),
            .out_tag  (fp_tag)
        );
      end else begin : g_plain
        /* verilator lint_off UNUSEDSIGNAL */
        wire unused_tag;
        /* verilator lint_on UNUSEDSIGNAL */
        nh_fp32_add #(
            .TAG_W(1)
        ) u_add (
            .clk      (clk),
            .rst      (rst | abort_req),
            .in_valid (fin_valid_reg),
            .in_a     (fin_e_reg[ln*32+:32]),
            .in_b     (fin_o_reg[ln*32+:32]),
            .in_tag   (1'b0),
            .out_valid(fp_lane_valid[ln]),
            .out_sum  (fp_sum[ln*32+:32]),
            .out_tag  (unused_tag)
        );
      end
    end
  endgenerate

  assign fp_valid = fp_lane_valid[0];

  // INT4 vector of the applied half h: lane (d, j) takes column
  // h*ARRAY_COLS/2 + j/2 of row d, its E sum for even j, its O sum for odd j
  // (channel n0 + h*ARRAY_COLS + j).
  integer d;
  integer j;
  integer src;
  always @* begin
    i4_vec = {DATA_W{1'b0}};
    for (d = 0; d < DR_ROWS; d = d + 1) begin
      for (j = 0; j < COLS; j = j + 1) begin
        src = d * COLS + (j / 2) + (shift_half_reg ? HALF : 0);
        if ((j % 2) == 0) begin
          i4_vec[(d*COLS+j)*32+:32] = arr_dr_data[src*32+:32];
        end else begin
          i4_vec[(d*COLS+j)*32+:32] = arr_dr_data_odd[src*32+:32];
        end
      end
    end
  end

  // FIFO input: an INT8 or INT4 vector in the cycle its step is applied, a
  // BF16 vector from the FP32 path (never both: fmt_ok keeps them apart).
  assign push      = (applied & ~shift_fp_reg) | fp_valid;
  assign push_fp   = fp_valid;
  assign push_row  = fp_valid ? fp_tag[ROW_W-1:0] : push_row_reg;
  assign push_last = fp_valid ? fp_tag[ROW_W] : applied_last;
  assign push_data = fp_valid ? fp_sum : (shift_i4_reg ? i4_vec : arr_dr_data);
  // Checksum tile bounds: an INT4 tile's sum covers both halves.
  assign push_cs_first = (push_row == {ROW_W{1'b0}}) & (fp_valid | ~shift_half_reg);
  assign push_cs_last  = fp_valid ? fp_tag[ROW_W] : (applied & shift_tlast_reg);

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
      .s_data ({push_fp, push_last, push_row, push_data}),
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

  reg                    vin_valid_reg;
  reg [VEC_LANES*32-1:0] vin_data_reg;
  reg [             1:0] vin_tag_reg;

  // The pushed vector is registered before the tree: the drained data
  // arrive late in the cycle (bank select and row shift of the array), so
  // the tree's first adders get a stage of their own.
  always @(posedge clk) begin
    if (rst || abort_req) begin
      vin_valid_reg <= 1'b0;
    end else begin
      vin_valid_reg <= push;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      vin_data_reg <= push_data;
      vin_tag_reg  <= {push_cs_first, push_cs_last};
    end
  end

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
      .in_valid (vin_valid_reg & ~abort_req),
      .in_data  (vin_data_reg),
      .in_tag   (vin_tag_reg),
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

  assign arr_dr_shift = shift_q;
  assign arr_dr_bank  = shift_bank_q;
  assign credit_ret   = credit_reg;
  assign quiesced     = quiesced_reg;
  assign dr_data      = fifo_m_data[DATA_W-1:0];
  assign dr_row0      = fifo_m_data[DATA_W+:ROW_W];
  assign dr_last      = fifo_m_data[FIFO_W-2];
  assign dr_fp        = fifo_m_data[FIFO_W-1];

  // The bank order is implied (banks alternate from 0 after reset or abort);
  // the checker compares tile_done_bank with it. The FIFO never refuses a
  // push (credits), which the checker also asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = fifo_s_ready ^ (^fifo_count) ^ (^fp_lane_valid[VEC_LANES-1:1]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// nh_spad_init: zero sweep of the scratchpad after reset.
// From reset, init_active is high and init_row walks rows 0..ROWS-1, one per
// cycle; every bank writes the code word of the data word zero to init_row
// through its normal RAM write path in the same cycle, so the sweep takes
// ROWS cycles for all banks in parallel. The cycle after the last row,
// init_active falls and init_done rises and stays high until reset.
// Latency: with cycle 0 the first cycle out of reset, row k is written in
// cycle k and init_done is high from cycle ROWS on.
// Handshakes: none; init_done is a registered level gating every grant.
`include "nh_defs.vh"

module nh_spad_init #(
    parameter integer ROWS = 4096
) (
    // Clock and reset
    input  wire                    clk,
    input  wire                    rst,
    // Sweep state to the banks and the arbiter
    output wire                    init_active,
    output wire [$clog2(ROWS)-1:0] init_row,
    output wire                    init_done
);

  localparam integer ROW_W = $clog2(ROWS);
  localparam integer ROW_LAST_I = ROWS - 1;
  localparam [ROW_W-1:0] ROW_LAST = ROW_LAST_I[ROW_W-1:0];

  generate
    if (ROWS < 2 || (1 << ROW_W) != ROWS) begin : g_check_params
      $fatal(1, "nh_spad_init: ROWS must be a power of two, at least 2");
    end
  endgenerate

  reg             active_reg;
  reg             active_next;
  reg [ROW_W-1:0] row_reg;
  reg [ROW_W-1:0] row_next;
  reg             done_reg;
  reg             done_next;

  always @* begin
    row_next = row_reg;
    if (active_reg) begin
      row_next = row_reg + 1'b1;
    end
  end

  always @* begin
    active_next = active_reg;
    done_next   = done_reg;
    if (active_reg && row_reg == ROW_LAST) begin
      active_next = 1'b0;
      done_next   = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg <= 1'b1;
      row_reg    <= {ROW_W{1'b0}};
      done_reg   <= 1'b0;
    end else begin
      active_reg <= active_next;
      row_reg    <= row_next;
      done_reg   <= done_next;
    end
  end

  assign init_active = active_reg;
  assign init_row    = row_reg;
  assign init_done   = done_reg;

endmodule

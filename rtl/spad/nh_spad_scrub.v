// nh_spad_scrub: background scrubber address walker and pacing.
// While scrub_en is high (and after the zero sweep), the scrubber raises one
// scrub read at a time for word {scrub_row, scrub_bank}; the pointer walks
// every bank of a row, then the next row, and wraps. The arbiter grants it
// only in a cycle with no client request on that bank. The bank reports the
// outcome in its stage 4 (scrub_done): the pointer advances, or stays if the
// bank had to give the write-back slot of a corrected word to a client
// (scrub_retry), so that word is read again.
// Latency: the next request rises max(6, scrub_interval + 2) cycles after
// the previous grant: the read is done in its stage 4, and the pacing
// counter loads at the grant and counts down to zero.
// Handshakes: scrub_req is held until scrub_gnt or scrub_en falls.
`include "nh_defs.vh"

module nh_spad_scrub #(
    parameter integer BANKS = 16,
    parameter integer ROWS  = 4096
) (
    // Clock and reset
    input  wire                     clk,
    input  wire                     rst,
    // Control
    input  wire                     init_done,
    input  wire                     scrub_en,
    input  wire [             23:0] scrub_interval,
    // Request to the arbiter
    output wire                     scrub_req,
    output wire [$clog2(BANKS)-1:0] scrub_bank,
    output wire [ $clog2(ROWS)-1:0] scrub_row,
    input  wire                     scrub_gnt,
    // Outcome from the bank
    input  wire                     scrub_done,
    input  wire                     scrub_retry
);

  localparam integer BANK_W = $clog2(BANKS);
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer PTR_W = BANK_W + ROW_W;
  localparam integer INTERVAL_W = 24;
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_REQ = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT = 2'd2;

  generate
    if (BANKS < 2 || (1 << BANK_W) != BANKS || ROWS < 2 || (1 << ROW_W) != ROWS)
    begin : g_check_params
      $fatal(1, "nh_spad_scrub: BANKS and ROWS must be powers of two, at least 2");
    end
  endgenerate

  reg [   STATE_W-1:0] state_reg;
  reg [   STATE_W-1:0] state_next;
  reg [INTERVAL_W-1:0] wait_cnt_reg;
  reg [INTERVAL_W-1:0] wait_cnt_next;
  reg [     PTR_W-1:0] ptr_reg;
  reg [     PTR_W-1:0] ptr_next;

  // Sequencing: one scrub read in flight.
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (scrub_en && init_done && wait_cnt_reg == {INTERVAL_W{1'b0}}) begin
          state_next = ST_REQ;
        end
      end
      ST_REQ: begin
        if (scrub_gnt) begin
          state_next = ST_WAIT;
        end else if (!scrub_en) begin
          state_next = ST_IDLE;
        end
      end
      ST_WAIT: begin
        if (scrub_done) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // Pacing: reload at each grant, count down to zero.
  always @* begin
    wait_cnt_next = wait_cnt_reg;
    if (scrub_gnt) begin
      wait_cnt_next = scrub_interval;
    end else if (wait_cnt_reg != {INTERVAL_W{1'b0}}) begin
      wait_cnt_next = wait_cnt_reg - 1'b1;
    end
  end

  // Word pointer: advances when a word is done without a retry.
  always @* begin
    ptr_next = ptr_reg;
    if (state_reg == ST_WAIT && scrub_done && !scrub_retry) begin
      ptr_next = ptr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg    <= ST_IDLE;
      wait_cnt_reg <= {INTERVAL_W{1'b0}};
      ptr_reg      <= {PTR_W{1'b0}};
    end else begin
      state_reg    <= state_next;
      wait_cnt_reg <= wait_cnt_next;
      ptr_reg      <= ptr_next;
    end
  end

  assign scrub_req  = (state_reg == ST_REQ);
  assign scrub_bank = ptr_reg[BANK_W-1:0];
  assign scrub_row  = ptr_reg[PTR_W-1:BANK_W];

endmodule

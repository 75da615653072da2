// nh_spad_inj: error-injection control of the scratchpad.
// inj_arm captures the request: word mode selects word inj_addr (its bank
// inj_addr[B-1:0] ^ inj_addr[2B-1:B] and its row inj_addr >> B); bank mode
// selects every row of bank inj_addr. An address beyond the scratchpad (or a
// bank index beyond SPAD_BANKS) selects nothing. The flip pattern has bit
// inj_bit0 set, and bit inj_bit1 if inj_double; bit indices 0..63 are data
// bits and 64..71 check bits; an index above 71 flips nothing. While armed,
// the first RAM write that matches (not the zero sweep) stores its code word
// XOR the pattern and reports inj_used; that ends the injection.
// Latency: the injection is armed from the cycle after inj_arm; inj_done
// pulses the cycle after the write. Handshakes: inj_arm and inj_done are
// pulses; an inj_arm while armed replaces the pending request.
`include "nh_defs.vh"

module nh_spad_inj #(
    parameter integer BANKS   = 16,
    parameter integer WADDR_W = 16
) (
    // Clock and reset
    input  wire                               clk,
    input  wire                               rst,
    // Control from the register file
    input  wire                               inj_arm,
    input  wire                               inj_bank_mode,
    input  wire                               inj_double,
    input  wire [                        6:0] inj_bit0,
    input  wire [                        6:0] inj_bit1,
    input  wire [                       31:0] inj_addr,
    output wire                               inj_done,
    // Armed request to the banks
    output wire                               armed,
    output wire                               bank_mode,
    output wire [                  BANKS-1:0] bank_sel,
    output wire [WADDR_W-$clog2(BANKS)-1:0]   row,
    output wire [        `NH_SPAD_CODE_W-1:0] flip,
    input  wire [                  BANKS-1:0] used
);

  localparam integer BANK_W = $clog2(BANKS);
  localparam integer ROW_W = WADDR_W - BANK_W;
  localparam integer CODE_W = `NH_SPAD_CODE_W;
  localparam integer ADDR_W = 32;
  localparam integer BIT_IDX_W = 7;

  generate
    if (BANKS < 2 || (1 << BANK_W) != BANKS || WADDR_W < 2 * BANK_W || WADDR_W >= ADDR_W)
    begin : g_check_params
      $fatal(1, "nh_spad_inj: BANKS a power of two >= 2, 2*log2(BANKS) <= WADDR_W < 32");
    end
  endgenerate

  reg              armed_reg;
  reg              armed_next;
  reg              done_reg;
  reg              done_next;
  reg              mode_reg;
  reg [ BANKS-1:0] sel_reg;
  reg [ BANKS-1:0] sel_next;
  reg [ ROW_W-1:0] row_reg;
  reg [CODE_W-1:0] flip_reg;
  reg [CODE_W-1:0] flip_next;

  wire             word_in_range;
  wire             bank_in_range;
  wire [BANK_W-1:0] word_bank;

  assign word_in_range = (inj_addr[ADDR_W-1:WADDR_W] == {(ADDR_W - WADDR_W) {1'b0}});
  assign bank_in_range = (inj_addr[ADDR_W-1:BANK_W] == {(ADDR_W - BANK_W) {1'b0}});
  assign word_bank     = inj_addr[BANK_W-1:0] ^ inj_addr[2*BANK_W-1:BANK_W];

  always @* begin : p_sel
    integer i;
    for (i = 0; i < BANKS; i = i + 1) begin
      if (inj_bank_mode) begin
        sel_next[i] = bank_in_range && (inj_addr[BANK_W-1:0] == i[BANK_W-1:0]);
      end else begin
        sel_next[i] = word_in_range && (word_bank == i[BANK_W-1:0]);
      end
    end
  end

  always @* begin : p_flip
    integer i;
    for (i = 0; i < CODE_W; i = i + 1) begin
      flip_next[i] = (inj_bit0 == i[BIT_IDX_W-1:0]) || (inj_double && inj_bit1 == i[BIT_IDX_W-1:0]);
    end
  end

  always @* begin
    armed_next = armed_reg;
    if (inj_arm) begin
      armed_next = 1'b1;
    end else if (|used) begin
      armed_next = 1'b0;
    end
  end

  always @* begin
    done_next = armed_reg && (|used);
  end

  always @(posedge clk) begin
    if (rst) begin
      armed_reg <= 1'b0;
      done_reg  <= 1'b0;
    end else begin
      armed_reg <= armed_next;
      done_reg  <= done_next;
    end
  end

  always @(posedge clk) begin
    if (inj_arm) begin
      mode_reg <= inj_bank_mode;
      sel_reg  <= sel_next;
      row_reg  <= inj_addr[WADDR_W-1:BANK_W];
      flip_reg <= flip_next;
    end
  end

  assign inj_done  = done_reg;
  assign armed     = armed_reg;
  assign bank_mode = mode_reg;
  assign bank_sel  = sel_reg;
  assign row       = row_reg;
  assign flip      = flip_reg;

endmodule

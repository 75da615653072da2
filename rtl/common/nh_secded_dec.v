// nh_secded_dec: Hsiao (72,64) SECDED decoder of a scratchpad code word.
// Combinational. The syndrome is the received check bits XOR the check bits
// recomputed from the received data (nh_secded_enc). A syndrome equal to a
// data-bit column flips that bit; one equal to a check-bit column (weight 1)
// leaves the data as received; both raise sbe. Any other non-zero syndrome
// (even weight, or an odd weight that is no column) raises dbe and the data
// is returned as received. Depth: XOR tree, 8-bit compare, XOR.
// Latency: none (combinational). Handshakes: none.
`include "nh_defs.vh"
`include "nh_secded.vh"

module nh_secded_dec (
    // Code word in
    input  wire [`NH_SPAD_CODE_W-1:0]                  code,
    // Corrected data and error flags out
    output wire [`NH_SPAD_WORD_W-1:0]                  data,
    output wire                                        sbe,
    output wire                                        dbe,
    output wire [`NH_SPAD_CODE_W-`NH_SPAD_WORD_W-1:0] syndrome
);

  localparam integer DATA_W = `NH_SPAD_WORD_W;
  localparam integer CHK_W = `NH_SPAD_CODE_W - `NH_SPAD_WORD_W;
  localparam [DATA_W*CHK_W-1:0] COLS = `NH_SECDED_COLS;

  wire [`NH_SPAD_CODE_W-1:0] recoded;
  wire [         DATA_W-1:0] data_flip;
  wire [          CHK_W-1:0] check_hit;
  // Only the recomputed check bits are needed; the data half of the
  // re-encoded word is the received data.
  wire [         DATA_W-1:0] unused_recoded_data;

  nh_secded_enc u_recode (
      .data(code[DATA_W-1:0]),
      .code(recoded)
  );

  assign unused_recoded_data = recoded[DATA_W-1:0];
  assign syndrome = code[DATA_W+:CHK_W] ^ recoded[DATA_W+:CHK_W];

  genvar i;
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_data_col
      localparam [CHK_W-1:0] COL = COLS[i*CHK_W+:CHK_W];
      assign data_flip[i] = (syndrome == COL);
    end
    for (i = 0; i < CHK_W; i = i + 1) begin : g_check_col
      localparam [CHK_W-1:0] COL = 1 << i;
      assign check_hit[i] = (syndrome == COL);
    end
  endgenerate

  assign data = code[DATA_W-1:0] ^ data_flip;
  assign sbe  = (|data_flip) | (|check_hit);
  assign dbe  = (|syndrome) & ~sbe;

endmodule

// nh_secded_enc: Hsiao (72,64) SECDED encoder of a scratchpad word.
// Combinational. code[63:0] is the data word, code[71:64] the eight check
// bits; check bit r is the even parity of the data bits whose column (table
// in nh_secded.vh) has bit r set. Each check bit is one balanced XOR tree of
// 26 inputs (about five XOR levels).
// Latency: none (combinational). Handshakes: none.
`include "nh_defs.vh"
`include "nh_secded.vh"

module nh_secded_enc (
    // Data word in, code word out
    input  wire [`NH_SPAD_WORD_W-1:0] data,
    output wire [`NH_SPAD_CODE_W-1:0] code
);

  localparam integer DATA_W = `NH_SPAD_WORD_W;
  localparam integer CHK_W = `NH_SPAD_CODE_W - `NH_SPAD_WORD_W;
  localparam [DATA_W*CHK_W-1:0] COLS = `NH_SECDED_COLS;

  // Data bits that enter check bit r (one row of the parity-check matrix).
  function automatic [DATA_W-1:0] row_mask(input integer r);
    integer i;
    begin
      row_mask = {DATA_W{1'b0}};
      for (i = 0; i < DATA_W; i = i + 1) begin
        row_mask[i] = COLS[i*CHK_W+r];
      end
    end
  endfunction

  wire [CHK_W-1:0] check;

  genvar r;
  generate
    for (r = 0; r < CHK_W; r = r + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = row_mask(r);
      assign check[r] = ^(data & MASK);
    end
  endgenerate

  assign code = {check, data};

endmodule

// nh_rd_tag_dl: tag delay line of one scratchpad read lane.
// Function: tracks the read that a client took into a request register it
// does not own (the VEC lanes' registers of nh_vec_store): take loads the
// read's tag and sets the in-flight flag, which stays set until the grant;
// at the grant the tag enters a line of DL stages, and the last stage
// (due, due_tag) is valid exactly in the cycle of the read's response
// (DL = NH_SPAD_RD_LAT, the scratchpad's grant-to-response latency).
// Handshakes: take/grant (a take while a read is in flight only in the cycle
// of its grant; a grant only while in flight). No back-pressure on due.
// Latency: grant in cycle t to due in cycle t + DL.
// Abort: clears the in-flight flag (the request register is cleared with
// it); the stages are not cleared, since the reads already granted are still
// answered, and busy stays high until they are.
`include "nh_defs.vh"

module nh_rd_tag_dl #(
    parameter integer TAG_W = 8,
    parameter integer DL    = `NH_SPAD_RD_LAT
) (
    // Clock and reset
    input  wire             clk,
    input  wire             rst,
    input  wire             abort_req,
    // Read taken into the request register, its tag; the register's grant
    input  wire             take,
    input  wire [TAG_W-1:0] take_tag,
    input  wire             grant,
    // A taken read waits for its grant
    output wire             infl,
    // The response is due in this cycle, with the tag of its read
    output wire             due,
    output wire [TAG_W-1:0] due_tag,
    // A granted read is still unanswered
    output wire             busy
);

  generate
    if (TAG_W < 1 || DL < 2) begin : g_param_check
      $fatal(1, "nh_rd_tag_dl: TAG_W must be at least 1 and DL at least 2");
    end
  endgenerate

  reg infl_reg;
  reg infl_next;
  reg [TAG_W-1:0] infl_tag_reg;
  reg [DL-1:0] dl_valid_reg;
  reg [DL*TAG_W-1:0] dl_tag_reg;
  wire issue = grant && infl_reg;

  // One taken read waits in the request register until granted.
  always @* begin
    infl_next = take || (infl_reg && !grant);
    if (abort_req) begin
      infl_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      infl_reg <= 1'b0;
    end else begin
      infl_reg <= infl_next;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      infl_tag_reg <= take_tag;
    end
  end

  // Not cleared by abort: the reads are still in flight in the scratchpad.
  always @(posedge clk) begin
    if (rst) begin
      dl_valid_reg <= {DL{1'b0}};
    end else begin
      dl_valid_reg <= {dl_valid_reg[DL-2:0], issue};
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      dl_tag_reg[0+:TAG_W] <= infl_tag_reg;
    end
  end

  genvar d;
  generate
    for (d = 1; d < DL; d = d + 1) begin : g_dl
      always @(posedge clk) begin
        if (dl_valid_reg[d-1]) begin
          dl_tag_reg[d*TAG_W+:TAG_W] <= dl_tag_reg[(d-1)*TAG_W+:TAG_W];
        end
      end
    end
  endgenerate

  assign infl = infl_reg;
  assign due = dl_valid_reg[DL-1];
  assign due_tag = dl_tag_reg[(DL-1)*TAG_W+:TAG_W];
  assign busy = |dl_valid_reg;

endmodule

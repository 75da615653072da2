// nh_vec_ftab_rd_chk: concurrent assertions for the read port of
// nh_vec_ftab (bound in nh_vec_fnu_binds.sv). A read is accepted only while
// no load starts or runs and no RAM write is due, and its word is returned
// NH_FTAB_RD_LAT (2) cycles after acceptance.
module nh_vec_ftab_rd_chk (
    input logic clk,
    input logic rst,
    input logic ft_rd_valid,
    input logic ft_rd_ready,
    input logic ft_rd_rvalid,
    input logic ld_start,
    input logic ld_busy,
    input logic ram_we
);

  logic rst_seen;
  logic [1:0] rst_seen_hist;

  initial begin
    rst_seen = 1'b0;
    rst_seen_hist = 2'b00;
  end

  always @(posedge clk) begin
    rst_seen_hist <= {rst_seen_hist[0], rst};
    if (rst && (rst_seen_hist == 2'b11)) begin
      rst_seen <= 1'b1;
    end
  end

  logic fire_q1;
  logic fire_q2;

  always @(posedge clk) begin
    if (rst) begin
      fire_q1 <= 1'b0;
      fire_q2 <= 1'b0;
    end else begin
      fire_q1 <= ft_rd_valid && ft_rd_ready;
      fire_q2 <= fire_q1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst || !rst_seen); a_rd_no_load :
  assert property (ft_rd_valid && ft_rd_ready |-> !ld_start && !ld_busy && !ram_we);
  a_rd_word :
  assert property (ft_rd_rvalid == fire_q2);

endmodule

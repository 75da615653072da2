// Technology map from the memory library cells of fakeram.lib.txt to the
// ASAP7 platform's SRAM macros. Synthesis only; one macro per cell. The
// register file's shared clock CLK_C is also on each port's clock pin.

module \$__NH_FAKERAM7_256X32_ (
    input  wire        PORT_A_CLK,
    input  wire        PORT_A_CLK_EN,
    input  wire        PORT_A_WR_EN,
    input  wire [ 7:0] PORT_A_ADDR,
    input  wire [31:0] PORT_A_WR_DATA,
    output wire [31:0] PORT_A_RD_DATA
);
  fakeram7_256x32 u_macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );
endmodule

module \$__NH_FAKERAM7_2048X39_ (
    input  wire        PORT_A_CLK,
    input  wire        PORT_A_CLK_EN,
    input  wire        PORT_A_WR_EN,
    input  wire [10:0] PORT_A_ADDR,
    input  wire [38:0] PORT_A_WR_DATA,
    output wire [38:0] PORT_A_RD_DATA
);
  fakeram7_2048x39 u_macro (
      .clk    (PORT_A_CLK),
      .ce_in  (PORT_A_CLK_EN),
      .we_in  (PORT_A_WR_EN),
      .addr_in(PORT_A_ADDR),
      .wd_in  (PORT_A_WR_DATA),
      .rd_out (PORT_A_RD_DATA)
  );
endmodule

module \$__NH_FAKEREGFILE_128X64_ (
    input  wire        CLK_C,
    input  wire        PORT_W_CLK,
    input  wire        PORT_W_WR_EN,
    input  wire [ 6:0] PORT_W_ADDR,
    input  wire [63:0] PORT_W_WR_DATA,
    input  wire        PORT_R_CLK,
    input  wire        PORT_R_CLK_EN,
    input  wire [ 6:0] PORT_R_ADDR,
    output wire [63:0] PORT_R_RD_DATA
);
  fakeregfile_128x64 u_macro (
      .wclk     (PORT_W_CLK),
      .wen_in   (PORT_W_WR_EN),
      .waddr_in (PORT_W_ADDR),
      .wdata_in (PORT_W_WR_DATA),
      .wmask_in ({64{1'b1}}),
      .rclk     (PORT_R_CLK),
      .ren_in   (PORT_R_CLK_EN),
      .raddr_in (PORT_R_ADDR),
      .rdata_out(PORT_R_RD_DATA)
  );
endmodule

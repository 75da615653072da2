// nh_gls_reset_tb: reset check of the synthesized smallcell netlist from
// unknown state. Every flop and RAM word of the netlist starts X. Both
// clocks run from time zero with both resets low and every AXI4 and
// AXI4-Lite input idle (VALID low, READY high, payload zero, or X with
// +payload_x). After the reset synchronizers have had time to assert, each
// output is sampled at every falling edge of its clock, through the rest of
// the reset, the release of both resets, and +check_cycles core cycles
// after it (default 2,048, past the scratchpad's initialization sweep).
// A control output (VALID, READY, irq_done, irq_fault, fault_fatal) that is
// X or Z at any sample fails the check, which names it with the time of its
// first unknown sample. Payload outputs (address, data, attributes) qualified
// by a VALID are reported but fail only with +strict. +no_reset keeps both
// resets high throughout, a self-test of the check: it must then fail.
// Ends with "GLS RESET: PASS" or $fatal.
`timescale 1ps / 1ps
`include "nh_defs.vh"
`include "nh_regs.vh"

`define NH_GLS_CHK(IDX, SIG) note_port(IDX, `"SIG`", ^(SIG));

module nh_gls_reset_tb;

  localparam integer CorePeriodPs = 2500;
  localparam integer RegPeriodPs = 10000;
  // clk_reg starts this far into the core period: the clocks are unrelated.
  localparam integer RegPhasePs = 3100;
  // Register-clock edges before sampling starts: the reset synchronizer
  // asserts its reset two edges after the reset input is low, and the
  // synchronous resets take effect at the next edge.
  localparam integer SettleRegCycles = 4;
  // Core cycles with both resets low in all.
  localparam integer ResetCoreCycles = 64;
  localparam integer CheckCyclesDefault = 2048;
  localparam integer AxiAddrW = `NH_AXI_ADDR_W;
  localparam integer RegAddrW = `NH_REG_ADDR_W;
  localparam integer AxiIdW = 3;
  localparam integer AxiDataW = 64;
  // Output table: control outputs first.
  localparam integer NumControl = 13;
  localparam integer NumPorts = NumControl + 24;

  // ------------------------------------------------------------ DUT ports
  reg                   clk;
  reg                   rst_n;
  reg                   clk_reg;
  reg                   rst_reg_n;
  wire [    AxiIdW-1:0] m_axi_awid;
  wire [  AxiAddrW-1:0] m_axi_awaddr;
  wire [           7:0] m_axi_awlen;
  wire [           2:0] m_axi_awsize;
  wire [           1:0] m_axi_awburst;
  wire                  m_axi_awlock;
  wire [           3:0] m_axi_awcache;
  wire [           2:0] m_axi_awprot;
  wire [           3:0] m_axi_awqos;
  wire                  m_axi_awvalid;
  reg                   m_axi_awready;
  wire [  AxiDataW-1:0] m_axi_wdata;
  wire [AxiDataW/8-1:0] m_axi_wstrb;
  wire                  m_axi_wlast;
  wire                  m_axi_wvalid;
  reg                   m_axi_wready;
  reg  [    AxiIdW-1:0] m_axi_bid;
  reg  [           1:0] m_axi_bresp;
  reg                   m_axi_bvalid;
  wire                  m_axi_bready;
  wire [    AxiIdW-1:0] m_axi_arid;
  wire [  AxiAddrW-1:0] m_axi_araddr;
  wire [           7:0] m_axi_arlen;
  wire [           2:0] m_axi_arsize;
  wire [           1:0] m_axi_arburst;
  wire                  m_axi_arlock;
  wire [           3:0] m_axi_arcache;
  wire [           2:0] m_axi_arprot;
  wire [           3:0] m_axi_arqos;
  wire                  m_axi_arvalid;
  reg                   m_axi_arready;
  reg  [    AxiIdW-1:0] m_axi_rid;
  reg  [  AxiDataW-1:0] m_axi_rdata;
  reg  [           1:0] m_axi_rresp;
  reg                   m_axi_rlast;
  reg                   m_axi_rvalid;
  wire                  m_axi_rready;
  reg  [  RegAddrW-1:0] s_axil_awaddr;
  reg  [           2:0] s_axil_awprot;
  reg                   s_axil_awvalid;
  wire                  s_axil_awready;
  reg  [          31:0] s_axil_wdata;
  reg  [           3:0] s_axil_wstrb;
  reg                   s_axil_wvalid;
  wire                  s_axil_wready;
  wire [           1:0] s_axil_bresp;
  wire                  s_axil_bvalid;
  reg                   s_axil_bready;
  reg  [  RegAddrW-1:0] s_axil_araddr;
  reg  [           2:0] s_axil_arprot;
  reg                   s_axil_arvalid;
  wire                  s_axil_arready;
  wire [          31:0] s_axil_rdata;
  wire [           1:0] s_axil_rresp;
  wire                  s_axil_rvalid;
  reg                   s_axil_rready;
  wire                  irq_done;
  wire                  irq_fault;
  wire                  fault_fatal;

  nh_gls_smallcell u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .clk_reg       (clk_reg),
      .rst_reg_n     (rst_reg_n),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awlock  (m_axi_awlock),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awqos   (m_axi_awqos),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arlock  (m_axi_arlock),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arqos   (m_axi_arqos),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq_done      (irq_done),
      .irq_fault     (irq_fault),
      .fault_fatal   (fault_fatal)
  );

  // ------------------------------------------------------------ clocks
  initial begin
    clk = 1'b0;
    forever #(CorePeriodPs / 2) clk = ~clk;
  end

  initial begin
    clk_reg = 1'b0;
    #(RegPhasePs);
    forever #(RegPeriodPs / 2) clk_reg = ~clk_reg;
  end

  // ------------------------------------------------------------ idle inputs
  reg payload_x;
  reg strict;
  reg no_reset;

  task automatic drive_idle_inputs;
    reg [AxiDataW-1:0] fill;
    begin
      fill = payload_x ? {AxiDataW{1'bx}} : {AxiDataW{1'b0}};
      m_axi_awready  = 1'b1;
      m_axi_wready   = 1'b1;
      m_axi_arready  = 1'b1;
      m_axi_bvalid   = 1'b0;
      m_axi_rvalid   = 1'b0;
      m_axi_bid      = fill[AxiIdW-1:0];
      m_axi_bresp    = fill[1:0];
      m_axi_rid      = fill[AxiIdW-1:0];
      m_axi_rdata    = fill;
      m_axi_rresp    = fill[1:0];
      m_axi_rlast    = fill[0];
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_arvalid = 1'b0;
      s_axil_bready  = 1'b1;
      s_axil_rready  = 1'b1;
      s_axil_awaddr  = fill[RegAddrW-1:0];
      s_axil_awprot  = fill[2:0];
      s_axil_wdata   = fill[31:0];
      s_axil_wstrb   = fill[3:0];
      s_axil_araddr  = fill[RegAddrW-1:0];
      s_axil_arprot  = fill[2:0];
    end
  endtask

  // ------------------------------------------------------------ output checks
  reg     [8*24-1:0] port_name   [0:NumPorts-1];
  integer            x_samples   [0:NumPorts-1];
  time               first_x     [0:NumPorts-1];
  reg                first_in_rst[0:NumPorts-1];
  integer            samples     [0:NumPorts-1];
  reg                sampling;
  integer            idx;

  initial begin
    for (idx = 0; idx < NumPorts; idx = idx + 1) begin
      x_samples[idx] = 0;
      samples[idx]   = 0;
      first_x[idx]   = 0;
    end
  end

  task automatic note_port(input integer index, input [8*24-1:0] name, input value);
    begin
      port_name[index] = name;
      samples[index]   = samples[index] + 1;
      if (value === 1'bx) begin
        if (x_samples[index] == 0) begin
          first_x[index]      = $time;
          first_in_rst[index] = !rst_n || !rst_reg_n;
        end
        x_samples[index] = x_samples[index] + 1;
      end
    end
  endtask

  // Core-domain outputs, sampled at the falling edge of clk (the flops have
  // settled after the rising edge; the simulation has no delays).
  always @(negedge clk) begin
    if (sampling) begin
      `NH_GLS_CHK(0, m_axi_awvalid)
      `NH_GLS_CHK(1, m_axi_wvalid)
      `NH_GLS_CHK(2, m_axi_bready)
      `NH_GLS_CHK(3, m_axi_arvalid)
      `NH_GLS_CHK(4, m_axi_rready)
      `NH_GLS_CHK(5, irq_done)
      `NH_GLS_CHK(6, irq_fault)
      `NH_GLS_CHK(7, fault_fatal)
      `NH_GLS_CHK(13, m_axi_awid)
      `NH_GLS_CHK(14, m_axi_awaddr)
      `NH_GLS_CHK(15, m_axi_awlen)
      `NH_GLS_CHK(16, m_axi_awsize)
      `NH_GLS_CHK(17, m_axi_awburst)
      `NH_GLS_CHK(18, m_axi_awlock)
      `NH_GLS_CHK(19, m_axi_awcache)
      `NH_GLS_CHK(20, m_axi_awprot)
      `NH_GLS_CHK(21, m_axi_awqos)
      `NH_GLS_CHK(22, m_axi_wdata)
      `NH_GLS_CHK(23, m_axi_wstrb)
      `NH_GLS_CHK(24, m_axi_wlast)
      `NH_GLS_CHK(25, m_axi_arid)
      `NH_GLS_CHK(26, m_axi_araddr)
      `NH_GLS_CHK(27, m_axi_arlen)
      `NH_GLS_CHK(28, m_axi_arsize)
      `NH_GLS_CHK(29, m_axi_arburst)
      `NH_GLS_CHK(30, m_axi_arlock)
      `NH_GLS_CHK(31, m_axi_arcache)
      `NH_GLS_CHK(32, m_axi_arprot)
      `NH_GLS_CHK(33, m_axi_arqos)
    end
  end

  // Register-domain outputs, sampled at the falling edge of clk_reg.
  always @(negedge clk_reg) begin
    if (sampling) begin
      `NH_GLS_CHK(8, s_axil_awready)
      `NH_GLS_CHK(9, s_axil_wready)
      `NH_GLS_CHK(10, s_axil_bvalid)
      `NH_GLS_CHK(11, s_axil_arready)
      `NH_GLS_CHK(12, s_axil_rvalid)
      `NH_GLS_CHK(34, s_axil_bresp)
      `NH_GLS_CHK(35, s_axil_rdata)
      `NH_GLS_CHK(36, s_axil_rresp)
    end
  end

  // ------------------------------------------------------------ sequence
  integer check_cycles;
  integer control_bad;
  integer payload_bad;
  time    release_time;
  time    first_sample_time;

  task automatic report;
    begin
      control_bad = 0;
      payload_bad = 0;
      for (idx = 0; idx < NumPorts; idx = idx + 1) begin
        if (samples[idx] == 0) begin
          $display("GLS RESET: %0s was never sampled", port_name[idx]);
          control_bad = control_bad + 1;
        end else if (x_samples[idx] != 0) begin
          $display("GLS RESET: %0s output %0s unknown in %0d of %0d samples, first at %0t %0s",
                   idx < NumControl ? "control" : "payload", port_name[idx], x_samples[idx],
                   samples[idx], first_x[idx], first_in_rst[idx] ? "(in reset)" : "(after reset)");
          if (idx < NumControl) begin
            control_bad = control_bad + 1;
          end else begin
            payload_bad = payload_bad + 1;
          end
        end
      end
      $display("GLS RESET: %0d control and %0d payload outputs sampled from %0t ps", NumControl,
               NumPorts - NumControl, first_sample_time);
      $display("GLS RESET: resets released at %0t ps, %0d core cycles checked after it",
               release_time, check_cycles);
      $display("GLS RESET: payload inputs %0s%0s", payload_x ? "X" : "zero",
               no_reset ? ", resets never asserted (self-test)" : "");
      $display("GLS RESET: %0d control and %0d payload outputs with unknown samples", control_bad,
               payload_bad);
    end
  endtask

  initial begin
    sampling  = 1'b0;
    payload_x = $test$plusargs("payload_x");
    strict    = $test$plusargs("strict");
    no_reset  = $test$plusargs("no_reset");
    if (!$value$plusargs("check_cycles=%d", check_cycles)) begin
      check_cycles = CheckCyclesDefault;
    end
    rst_n     = no_reset;
    rst_reg_n = no_reset;
    drive_idle_inputs();
    repeat (SettleRegCycles) @(posedge clk_reg);
    @(posedge clk);
    sampling          = 1'b1;
    first_sample_time = $time;
    repeat (ResetCoreCycles) @(posedge clk);
    // Each domain leaves reset on its own, register port first.
    @(negedge clk_reg);
    rst_reg_n = 1'b1;
    @(negedge clk);
    rst_n        = 1'b1;
    release_time = $time;
    repeat (check_cycles) @(posedge clk);
    @(negedge clk_reg);
    @(negedge clk);
    sampling = 1'b0;
    report();
    if (control_bad != 0 || (strict && payload_bad != 0)) begin
      $fatal(1, "GLS RESET: FAIL, %0d control and %0d payload outputs unknown", control_bad,
             payload_bad);
    end
    $display("GLS RESET: PASS");
    $finish;
  end

endmodule

// nh_dma_err: first failure of a DMA channel's active descriptor in burst
// order. Failure reports of the data paths (read response, read timeout,
// write response, write timeout, poison; pulses with the burst's sequence
// number, status and address) of the descriptor's direction and the
// keep-list failure of the walk (any direction) are reduced to two
// registered candidates per cycle (data paths; keep list, registered without
// a compare because its sequence number comes late in the cycle) and merged
// into the held failure, which keeps the report with the lowest sequence
// number (compared modulo 2^SEQ_W).
// Latency: a report is in err_v and the held fields 2 cycles after its pulse
// (candidate register, held register).
// Handshakes: none; clear (a new descriptor or abort) empties the candidate
// and the held failure.
`include "nh_defs.vh"
module nh_dma_err #(
    parameter integer SEQ_W = 12,
    parameter integer NERR  = 6
) (
    // Clock and reset
    input  wire                                   clk,
    input  wire                                   rst,
    // Direction of the active descriptor and clear
    input  wire [                            1:0] dir,
    input  wire                                   clear,
    // Failure reports (pulses)
    input  wire [                       NERR-1:0] err_valid,
    input  wire [                 NERR*SEQ_W-1:0] err_seq,
    input  wire [              NERR*`NH_ST_W-1:0] err_status,
    input  wire [       NERR*`NH_AXI_ADDR_W-1:0] err_addr,
    // Held first failure
    output wire                                   err_v,
    output wire [                   `NH_ST_W-1:0] err_st,
    output wire [             `NH_AXI_ADDR_W-1:0] err_a
);
  localparam integer AW = `NH_AXI_ADDR_W;
  localparam integer ST_W = `NH_ST_W;
  generate
    if (SEQ_W < 4 || NERR != 6) begin : g_check_params
      $fatal(1, "nh_dma_err: SEQ_W at least 4, six report inputs");
    end
  endgenerate

  reg               err_v_reg;
  reg               err_v_next;
  reg  [ SEQ_W-1:0] err_seq_reg;
  reg  [ SEQ_W-1:0] err_seq_next;
  reg  [  ST_W-1:0] err_status_reg;
  reg  [  ST_W-1:0] err_status_next;
  reg  [    AW-1:0] err_addr_reg;
  reg  [    AW-1:0] err_addr_next;

  // Candidate b replaces a when a is empty or b comes earlier in burst order
  // (sequence numbers compared modulo 2^SEQ_W; a descriptor stops issuing at
  // its first error, so the bursts in flight span far less than half that).
  function automatic earlier;
    input a_v;
    input [SEQ_W-1:0] a_seq;
    input b_v;
    input [SEQ_W-1:0] b_seq;
    reg [SEQ_W-1:0] diff;
    begin
      diff    = b_seq - a_seq;
      earlier = b_v && (!a_v || diff[SEQ_W-1]);
    end
  endfunction

  // Stage 1: the error inputs of the active direction reduced to one
  // candidate (at most two compare levels), registered. Input order: 0 read
  // response, 1 read timeout, 2 write response, 3 write timeout, 4 poison.
  reg               c01_v;
  reg  [ SEQ_W-1:0] c01_seq;
  reg  [  ST_W-1:0] c01_st;
  reg  [    AW-1:0] c01_a;
  reg               c23_v;
  reg  [ SEQ_W-1:0] c23_seq;
  reg  [  ST_W-1:0] c23_st;
  reg  [    AW-1:0] c23_a;
  reg               cw_v;
  reg  [ SEQ_W-1:0] cw_seq;
  reg  [  ST_W-1:0] cw_st;
  reg  [    AW-1:0] cw_a;
  reg               cand_v_next;
  reg  [ SEQ_W-1:0] cand_seq_next;
  reg  [  ST_W-1:0] cand_st_next;
  reg  [    AW-1:0] cand_a_next;
  reg               cand_v_reg;
  reg  [ SEQ_W-1:0] cand_seq_reg;
  reg  [  ST_W-1:0] cand_st_reg;
  reg  [    AW-1:0] cand_a_reg;

  always @* begin
    c01_v   = err_valid[0];
    c01_seq = err_seq[0+:SEQ_W];
    c01_st  = err_status[0+:ST_W];
    c01_a   = err_addr[0+:AW];
    if (earlier(c01_v, c01_seq, err_valid[1], err_seq[SEQ_W+:SEQ_W])) begin
      c01_v   = 1'b1;
      c01_seq = err_seq[SEQ_W+:SEQ_W];
      c01_st  = err_status[ST_W+:ST_W];
      c01_a   = err_addr[AW+:AW];
    end
    c23_v   = err_valid[2];
    c23_seq = err_seq[2*SEQ_W+:SEQ_W];
    c23_st  = err_status[2*ST_W+:ST_W];
    c23_a   = err_addr[2*AW+:AW];
    if (earlier(c23_v, c23_seq, err_valid[3], err_seq[3*SEQ_W+:SEQ_W])) begin
      c23_v   = 1'b1;
      c23_seq = err_seq[3*SEQ_W+:SEQ_W];
      c23_st  = err_status[3*ST_W+:ST_W];
      c23_a   = err_addr[3*AW+:AW];
    end
    cw_v   = c23_v;
    cw_seq = c23_seq;
    cw_st  = c23_st;
    cw_a   = c23_a;
    if (earlier(c23_v, c23_seq, err_valid[4], err_seq[4*SEQ_W+:SEQ_W])) begin
      cw_v   = 1'b1;
      cw_seq = err_seq[4*SEQ_W+:SEQ_W];
      cw_st  = err_status[4*ST_W+:ST_W];
      cw_a   = err_addr[4*AW+:AW];
    end
  end

  // Only the active descriptor's direction can report: DIR 0 reads, DIR 1
  // writes and poison, DIR 2 poison; input 5 (keep list) in every direction
  // goes to its own candidate register.
  reg               cd_v;
  reg  [ SEQ_W-1:0] cd_seq;
  reg  [  ST_W-1:0] cd_st;
  reg  [    AW-1:0] cd_a;

  always @* begin
    if (dir == `NH_DIR_RD) begin
      cd_v   = c01_v;
      cd_seq = c01_seq;
      cd_st  = c01_st;
      cd_a   = c01_a;
    end else if (dir == `NH_DIR_WR) begin
      cd_v   = cw_v;
      cd_seq = cw_seq;
      cd_st  = cw_st;
      cd_a   = cw_a;
    end else begin
      cd_v   = err_valid[4];
      cd_seq = err_seq[4*SEQ_W+:SEQ_W];
      cd_st  = err_status[4*ST_W+:ST_W];
      cd_a   = err_addr[4*AW+:AW];
    end
    cand_v_next   = cd_v;
    cand_seq_next = cd_seq;
    cand_st_next  = cd_st;
    cand_a_next   = cd_a;
    if (clear) begin
      cand_v_next = 1'b0;
    end
  end

  reg               klc_v_reg;
  reg  [ SEQ_W-1:0] klc_seq_reg;
  reg  [  ST_W-1:0] klc_st_reg;
  reg  [    AW-1:0] klc_a_reg;

  always @(posedge clk) begin
    if (rst) begin
      cand_v_reg <= 1'b0;
      klc_v_reg  <= 1'b0;
    end else begin
      cand_v_reg <= cand_v_next;
      klc_v_reg  <= err_valid[5] && !clear;
    end
  end

  always @(posedge clk) begin
    cand_seq_reg <= cand_seq_next;
    cand_st_reg  <= cand_st_next;
    cand_a_reg   <= cand_a_next;
    klc_seq_reg  <= err_seq[5*SEQ_W+:SEQ_W];
    klc_st_reg   <= err_status[5*ST_W+:ST_W];
    klc_a_reg    <= err_addr[5*AW+:AW];
  end

  // Stage 2: the earlier of the two candidates against the held error. The
  // held error is complete one cycle after the last event; completion comes
  // later (the drain check and the completion state take two cycles).
  reg               m_v;
  reg  [ SEQ_W-1:0] m_seq;
  reg  [  ST_W-1:0] m_st;
  reg  [    AW-1:0] m_a;

  always @* begin
    m_v   = cand_v_reg;
    m_seq = cand_seq_reg;
    m_st  = cand_st_reg;
    m_a   = cand_a_reg;
    if (earlier(cand_v_reg, cand_seq_reg, klc_v_reg, klc_seq_reg)) begin
      m_v   = 1'b1;
      m_seq = klc_seq_reg;
      m_st  = klc_st_reg;
      m_a   = klc_a_reg;
    end
  end

  always @* begin
    err_v_next      = err_v_reg;
    err_seq_next    = err_seq_reg;
    err_status_next = err_status_reg;
    err_addr_next   = err_addr_reg;
    if (earlier(err_v_reg, err_seq_reg, m_v, m_seq)) begin
      err_v_next      = 1'b1;
      err_seq_next    = m_seq;
      err_status_next = m_st;
      err_addr_next   = m_a;
    end
    if (clear) begin
      err_v_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      err_v_reg <= 1'b0;
    end else begin
      err_v_reg <= err_v_next;
    end
  end

  always @(posedge clk) begin
    err_seq_reg    <= err_seq_next;
    err_status_reg <= err_status_next;
    err_addr_reg   <= err_addr_next;
  end


  assign err_v  = err_v_reg;
  assign err_st = err_status_reg;
  assign err_a  = err_addr_reg;
endmodule

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_out_chk
  import egb_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fc_out_valid,
    input logic                       fc_out_ready,
    input egb_pix_t                   fc_out_pix,
    input logic                       m_axis_video_tvalid,
    input logic                       m_axis_video_tready,
    input logic     [AXIS_DATA_W-1:0] m_axis_video_tdata,
    input logic                       m_axis_video_tuser,
    input logic                       m_axis_video_tlast,
    input logic                       out_fc_eof,
    input logic                       head_valid,
    input logic     [            1:0] in_count
);

  logic port_line_open_q;
  logic [5+COORD_W+2*PIX_W-1:0] pix_used;

  // port position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_line_open_q <= 1'b0;
    end else if (m_axis_video_tvalid && m_axis_video_tready) begin
      port_line_open_q <= !m_axis_video_tlast;
    end
  end

  // stream manager rules
  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  logic [AXIS_DATA_W-1:0] tdata_prev_q;
  logic tuser_prev_q;
  logic tlast_prev_q;
  logic [5+COORD_W+2*PIX_W-1:0] pix_used_prev_q;

  always_ff @(posedge clk) begin
    tdata_prev_q <= m_axis_video_tdata;
    tuser_prev_q <= m_axis_video_tuser;
    tlast_prev_q <= m_axis_video_tlast;
    pix_used_prev_q <= pix_used;
  end

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_video_tvalid)
  else $error("tvalid in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid && !m_axis_video_tready |=> m_axis_video_tvalid &&
      (m_axis_video_tdata == tdata_prev_q) && (m_axis_video_tuser == tuser_prev_q) &&
      (m_axis_video_tlast == tlast_prev_q))
  else $error("output beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid |-> m_axis_video_tdata[AXIS_DATA_W-1:2*PIX_W] == '0)
  else $error("reserved tdata bits set");

  // bypass input, the fields that reach the port
  assign pix_used = {
    fc_out_pix.cut,
    fc_out_pix.sof,
    fc_out_pix.eol,
    fc_out_pix.eof,
    fc_out_pix.pad,
    fc_out_pix.x,
    fc_out_pix.luma,
    fc_out_pix.chroma
  };

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_out_valid && !fc_out_ready |=> fc_out_valid && (pix_used == pix_used_prev_q))
  else $error("bypass beat changed before it was taken");

  // input skid
  assert property (@(posedge clk) disable iff (!rst_n) in_count <= 2'd2)
  else $error("input skid count past two entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_out_ready == (in_count != 2'd2) && head_valid == (in_count != 2'd0))
  else $error("input skid ready or valid not formed from its count");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^fc_out_pix;

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid && m_axis_video_tuser |-> !port_line_open_q)
  else $error("start of frame inside an open line");

  assert property (@(posedge clk) disable iff (!rst_n) out_fc_eof |-> !port_line_open_q)
  else $error("end of frame reported inside an open line");

endmodule

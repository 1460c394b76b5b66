// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_out_chk
  import egb_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   eng_out_valid,
    input logic                   entry_push_ready,
    input logic                   entry_head_valid,
    input logic                   fc_out_valid,
    input logic                   m_axis_video_tvalid,
    input logic                   m_axis_video_tready,
    input logic [AXIS_DATA_W-1:0] m_axis_video_tdata,
    input logic                   m_axis_video_tuser,
    input logic                   m_axis_video_tlast,
    input logic                   out_fc_eof
);

  logic port_line_open_q;

  // port position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_line_open_q <= 1'b0;
    end else if (m_axis_video_tvalid && m_axis_video_tready) begin
      port_line_open_q <= !m_axis_video_tlast;
    end
  end

  // stream manager rules
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_video_tvalid)
  else $error("tvalid in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid && !m_axis_video_tready |=> m_axis_video_tvalid &&
      $stable(
      m_axis_video_tdata
  ) && $stable(
      m_axis_video_tuser
  ) && $stable(
      m_axis_video_tlast
  ))
  else $error("output beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid |-> m_axis_video_tdata[AXIS_DATA_W-1:2*PIX_W] == '0)
  else $error("reserved tdata bits set");

  // entry queue and sources
  assert property (@(posedge clk) disable iff (!rst_n) eng_out_valid |-> entry_push_ready)
  else $error("entry fifo overflow, credit lost");

  assert property (@(posedge clk) disable iff (!rst_n) !(entry_head_valid && fc_out_valid))
  else $error("engine result and bypass beat at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid && m_axis_video_tuser |-> !port_line_open_q)
  else $error("start of frame inside an open line");

  assert property (@(posedge clk) disable iff (!rst_n) out_fc_eof |-> !port_line_open_q)
  else $error("end of frame reported inside an open line");

endmodule

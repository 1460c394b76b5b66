// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_line_map_chk
  import egb_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             invalidate,
    input logic           [FRAME_SEQ_W-1:0] frame_seq,
    input logic                             wb_fc_line_valid,
    input egb_line_done_t                   wb_fc_line,
    input logic                             guard_q,
    input logic           [FRAME_SEQ_W-1:0] guard_seq_q,
    input logic           [ MAX_HEIGHT-1:0] map_q
);

  // frames that may wait for FRAME_DONE in the frame controller
  localparam int unsigned REPORT_FRAMES = 4;

  logic [FRAME_SEQ_W-1:0] age;
  logic [FRAME_SEQ_W-1:0] report_lag;
  logic clear_allowed;
  logic [MAX_HEIGHT-1:0] cleared;
  logic [MAX_HEIGHT-1:0] line_bit;

  // a report clears only if its frame is not older than the last invalidate
  assign age = wb_fc_line.seq - guard_seq_q;
  assign clear_allowed = wb_fc_line_valid && !wb_fc_line.error && !invalidate &&
      (!guard_q || (age < FRAME_SEQ_W'(128)));
  assign line_bit = MAX_HEIGHT'(1) << wb_fc_line.line;

  always_ff @(posedge clk) begin
    cleared <= clear_allowed ? line_bit : '0;
  end

  // frame_seq is the sequence number of the next frame to start. The guard lapses
  // 64 frames after an invalidation, which is safe because every report comes
  // from one of the last four frames started.
  assign report_lag = frame_seq - wb_fc_line.seq;

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid |-> (report_lag != '0) && (report_lag <= FRAME_SEQ_W'(REPORT_FRAMES)))
  else $error("line report from a frame not among the last four started");

  assert property (@(posedge clk) disable iff (!rst_n) ##1 (($past(
      map_q
  ) & ~map_q) & ~cleared) == '0)
  else $error("line map bit cleared without a current report");

  assert property (@(posedge clk) disable iff (!rst_n) invalidate |=> &map_q)
  else $error("invalidate left a line clear");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid && wb_fc_line.error && (wb_fc_line.line < COORD_W'(MAX_HEIGHT)) |=>
      map_q[$past(
      wb_fc_line.line
  )])
  else $error("error report left its line clear");

endmodule

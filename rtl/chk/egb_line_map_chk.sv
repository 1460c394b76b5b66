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
    input logic           [ MAX_HEIGHT-1:0] map_q,
    input logic           [    COORD_W-1:0] lookup_line,
    input logic                             lookup_init
);

  // frames that may wait for FRAME_DONE in the frame controller
  localparam int unsigned REPORT_FRAMES = 4;
  localparam int unsigned GUARD_FRAMES = 64;
  localparam int unsigned FRAMES_W = 8;

  logic [FRAME_SEQ_W-1:0] age;
  logic [FRAME_SEQ_W-1:0] report_lag;
  logic clear_allowed;
  logic [MAX_HEIGHT-1:0] cleared;
  logic [MAX_HEIGHT-1:0] line_bit;
  int unsigned frames_q;
  int unsigned frames;
  int unsigned invalidate_frame_q;
  logic seen_q;
  logic [FRAMES_W-1:0] frames_since;
  logic ref_clear;
  logic [MAX_HEIGHT-1:0] ref_map_q;
  logic [MAX_HEIGHT-1:0] map_prev_q;
  logic [MAX_HEIGHT-1:0] ref_cleared_q;
  logic [FRAME_SEQ_W-1:0] frame_seq_prev_q;
  logic [FRAME_SEQ_W-1:0] seq_step;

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

  // Values after |=> and ##1 are compared with flops of their own, not with
  // $past, because the simulator runs that function there many times slower.
  logic [MAX_HEIGHT-1:0] map_last_q;
  logic [COORD_W-1:0] report_line_prev_q;

  always_ff @(posedge clk) begin
    map_last_q <= map_q;
    report_line_prev_q <= wb_fc_line.line;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid |-> (report_lag != '0) && (report_lag <= FRAME_SEQ_W'(REPORT_FRAMES)))
  else $error("line report from a frame not among the last four started");

  assert property (@(posedge clk) disable iff (!rst_n) ##1 ((map_last_q & ~map_q) & ~cleared) == '0)
  else $error("line map bit cleared without a current report");

  assert property (@(posedge clk) disable iff (!rst_n) invalidate |=> &map_q)
  else $error("invalidate left a line clear");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid && wb_fc_line.error && (wb_fc_line.line < COORD_W'(MAX_HEIGHT)) |=>
      map_q[report_line_prev_q])
  else $error("error report left its line clear");

  // reference map
  // Frames are counted from the steps of frame_seq, which moves by one at each
  // frame start, so that the distance to the last invalidation does not wrap.
  assign seq_step = frame_seq - frame_seq_prev_q;
  assign frames = frames_q + int'(seq_step);
  assign frames_since = ((frames - invalidate_frame_q) > 255) ? 8'd255 :
      FRAMES_W'(frames - invalidate_frame_q);
  assign ref_clear = wb_fc_line_valid && !wb_fc_line.error && !invalidate &&
      (!seen_q || (FRAMES_W'(report_lag) <= frames_since));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_q <= 0;
      frame_seq_prev_q <= '0;
      invalidate_frame_q <= 0;
      seen_q <= 1'b0;
      ref_map_q <= '1;
      map_prev_q <= '1;
      ref_cleared_q <= '0;
    end else begin
      frames_q <= frames;
      frame_seq_prev_q <= frame_seq;
      if (invalidate) begin
        seen_q <= 1'b1;
        invalidate_frame_q <= frames;
      end
      if (invalidate) begin
        ref_map_q <= '1;
      end else if (wb_fc_line_valid && (wb_fc_line.line < COORD_W'(MAX_HEIGHT))) begin
        if (wb_fc_line.error) begin
          ref_map_q[wb_fc_line.line] <= 1'b1;
        end else if (ref_clear) begin
          ref_map_q[wb_fc_line.line] <= 1'b0;
        end
      end
      map_prev_q <= map_q;
      ref_cleared_q <= ref_clear ? line_bit : '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ((map_prev_q & ~map_q) & ~ref_cleared_q) == '0)
  else $error("line bit cleared other than by a current OKAY report");

  assert property (@(posedge clk) disable iff (!rst_n) map_q == ref_map_q)
  else $error("line map differs from the reference rule");

  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_init == ((lookup_line < COORD_W'(MAX_HEIGHT)) ? ref_map_q[lookup_line] : 1'b1))
  else $error("line lookup differs from the reference rule");

  assert property (@(posedge clk) disable iff (!rst_n) guard_q |-> seen_q)
  else $error("guard set without an invalidation");

  assert property (@(posedge clk) disable iff (!rst_n)
      guard_q |-> (FRAMES_W'(frame_seq - guard_seq_q) == frames_since) && (frames_since <= FRAMES_W'(GUARD_FRAMES)))
  else $error("guard sequence number out of step with the frames started");

  assert property (@(posedge clk) disable iff (!rst_n)
      !guard_q && seen_q |-> (frames_since >= FRAMES_W'(GUARD_FRAMES)))
  else $error("guard dropped early");

endmodule

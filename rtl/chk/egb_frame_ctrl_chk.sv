// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_frame_ctrl_chk
  import egb_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_axis_video_tready,
    input logic                           fifo_push_valid,
    input logic                           fifo_full,
    input logic      [              12:0] fifo_count,
    input logic                           overflow_d,
    input logic                           hdr_fc_sof_held,
    input logic                           frame_open_q,
    input logic                           cut_frame_d,
    input logic                           fc_regs_overflow,
    input logic                           fc_regs_commit,
    input logic                           sof_waiting_q,
    input logic                           emit,
    // only the start of frame flag is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [$bits(egb_pix_t):0] emit_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           stage_c_valid_q,
    input logic                           out_push_ready,
    input logic                           fc_eng_valid,
    input logic                           fc_eng_ready,
    input egb_pix_t                       fc_eng_pix,
    input logic                           fc_eng_map_init,
    input logic                           eng_valid_q,
    input logic                           bypass_valid_q,
    input logic                           gate_fc_ready,
    input logic                           out_pop,
    input logic                           out_take,
    input logic                           map_init,
    input egb_pix_t                       out_pix_q,
    input logic                           fc_fetch_start,
    input egb_snap_t                      fc_fetch_snap,
    input egb_snap_t [               1:0] snap_q,
    input logic                           snap_write,
    // only the parity of the sequence number is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [   FRAME_SEQ_W-1:0] seq_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           fetch_parity_q,
    input logic                           fc_out_valid,
    input logic                           fc_out_ready,
    input egb_pix_t                       fc_out_pix,
    input logic                           start_fire,
    input logic                           fifo_head_valid,
    // only the mark and the start of frame flag are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [              22:0] fifo_head,
    input egb_snap_t                      snap_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           frames_push_ready,
    input logic                           frame_done,
    input logic                           fc_regs_frame_done,
    input logic                           out_fc_eof,
    input logic                           wb_fc_closed,
    input logic                           frames_head_bypass,
    input logic      [               2:0] out_eof_count_q,
    input logic      [               2:0] wb_closed_count_q
);

  localparam int unsigned FIFO_DEPTH = 4096;
  localparam int unsigned FRAMES = 4;
  // the specification's limit of frames waiting for FRAME_DONE, which the joint
  // proof of the fetch and writeback assumes for model frames open at the writeback
  localparam int unsigned MODEL_FRAMES_OPEN = 4;

  logic commit_open_q;
  logic sof_emit;
  /* verilator lint_off UNUSEDSIGNAL */
  egb_pix_t emit_pix;
  /* verilator lint_on UNUSEDSIGNAL */
  egb_pix_t eng_pix_stable;
  logic [2:0] frames_queued_q;
  logic [3:0] model_open_q;
  logic [1:0] snap_written_q;

  // the map bit travels beside the beat, so the whole beat holds while it waits
  always_comb begin
    eng_pix_stable = fc_eng_pix;
  end

  // input side
  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  logic [12:0] fifo_count_prev_q;
  logic [2:0] out_eof_count_prev_q;
  logic [2:0] wb_closed_count_prev_q;
  egb_pix_t eng_pix_stable_prev_q;
  egb_pix_t fc_out_pix_prev_q;
  egb_pix_t out_pix_prev_q;

  always_ff @(posedge clk) begin
    out_pix_prev_q <= out_pix_q;
    fifo_count_prev_q <= fifo_count;
    out_eof_count_prev_q <= out_eof_count_q;
    wb_closed_count_prev_q <= wb_closed_count_q;
    eng_pix_stable_prev_q <= eng_pix_stable;
    fc_out_pix_prev_q <= fc_out_pix;
  end

  assert property (@(posedge clk) rst_n |-> s_axis_video_tready)
  else $error("tready low out of reset");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= 13'(FIFO_DEPTH))
  else $error("input fifo over its depth");

  assert property (@(posedge clk) disable iff (!rst_n) overflow_d == (fifo_push_valid && fifo_full))
  else $error("overflow not raised exactly on a dropped beat");

  assert property (@(posedge clk) disable iff (!rst_n) overflow_d |=> fc_regs_overflow)
  else $error("dropped beat not counted");

  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push_valid && fifo_full |=> fifo_count <= fifo_count_prev_q)
  else $error("beat stored into a full fifo");

  // one commit per start of frame
  assign emit_pix = emit_beat[$bits(egb_pix_t)-1:0];
  assign sof_emit = emit && emit_pix.sof;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_open_q <= 1'b0;
    end else if (fc_regs_commit) begin
      commit_open_q <= 1'b1;
    end else if (sof_emit) begin
      commit_open_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fc_regs_commit |-> !commit_open_q)
  else $error("second commit before the start of frame was sent");

  assert property (@(posedge clk) disable iff (!rst_n) sof_emit |-> commit_open_q)
  else $error("start of frame without a commit");

  assert property (@(posedge clk) disable iff (!rst_n) fc_regs_commit |-> !sof_waiting_q)
  else $error("commit while the previous start of frame waits for the engine");

  assert property (@(posedge clk) disable iff (!rst_n) fc_regs_commit |=> !fc_regs_commit)
  else $error("commit longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) start_fire |-> frames_push_ready)
  else $error("frame queue full at frame start");

  // hdr mark of the last model frame, taken from the start of frame at the fifo head
  localparam int unsigned HEAD_MERGED = 22;
  localparam int unsigned HEAD_TUSER = 21;
  localparam int unsigned HEAD_TLAST = 20;

  logic last_mark_q;
  logic mark_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_mark_q <= 1'b0;
      mark_seen_q <= 1'b0;
    end else if (start_fire && !snap_next.cfg.bypass) begin
      last_mark_q <= fifo_head[HEAD_MERGED];
      mark_seen_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire |-> fifo_head_valid && fifo_head[HEAD_TUSER])
  else $error("frame started without its start of frame at the fifo head");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_fire && !snap_next.cfg.bypass && mark_seen_q && (fifo_head[HEAD_MERGED] != last_mark_q)
      |-> snap_next.invalidate)
  else $error("model frame with another hdr mark than the last not invalidated");

  // cuts
  // A cut needs its start of frame at the fifo head, or one held in the merge with every
  // beat before it produced. Padding of a short line always comes before a cut.
  logic pad_owed_q;
  logic held_ready_q;
  logic cut_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_owed_q <= 1'b0;
      held_ready_q <= 1'b0;
      cut_seen_q <= 1'b0;
    end else begin
      if (start_fire || (emit && emit_pix.eol)) begin
        pad_owed_q <= 1'b0;
      end else if (emit && !emit_pix.cut && (emit_pix.pad || fifo_head[HEAD_TLAST])) begin
        pad_owed_q <= 1'b1;
      end
      if (start_fire || cut_frame_d) begin
        held_ready_q <= 1'b0;
      end else if (hdr_fc_sof_held && (fifo_count == '0) && !fifo_push_valid && frame_open_q &&
          !pad_owed_q) begin
        held_ready_q <= 1'b1;
      end
      if (start_fire || cut_frame_d) begin
        cut_seen_q <= cut_frame_d;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) cut_frame_d |-> frame_open_q && !pad_owed_q)
  else $error("cut with no frame open or inside the padding of a short line");

  assert property (@(posedge clk) disable iff (!rst_n)
      cut_frame_d |-> (fifo_head_valid && fifo_head[HEAD_TUSER]) || held_ready_q)
  else $error("cut without a start of frame at the fifo head or held in the merge");

  assert property (@(posedge clk) disable iff (!rst_n) held_ready_q |-> !emit || emit_pix.cut)
  else $error("pixel produced after every beat ahead of a held start of frame was read");

  assert property (@(posedge clk) disable iff (!rst_n)
      cut_seen_q && fifo_head_valid |-> fifo_head[HEAD_TUSER])
  else $error("beat other than a start of frame read after a cut");

  assert property (@(posedge clk) disable iff (!rst_n) frame_done |=> fc_regs_frame_done)
  else $error("frame done not reported");

  // frames done leave one a cycle, so ends of frame and closes wait in the
  // two counts, and a count that never passes the frames queued cannot wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames_queued_q <= '0;
    end else if (start_fire != frame_done) begin
      frames_queued_q <= start_fire ? frames_queued_q + 1'b1 : frames_queued_q - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) frames_queued_q <= 3'(FRAMES))
  else $error("more frames waiting for frame done than the queue holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      (out_eof_count_q <= frames_queued_q) && (wb_closed_count_q <= frames_queued_q))
  else $error("end of frame or close counted for a frame that is not waiting");

  assert property (@(posedge clk) disable iff (!rst_n)
      (out_fc_eof && !frame_done) |=> (out_eof_count_q == out_eof_count_prev_q + 3'd1))
  else $error("end of frame lost");

  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_fc_closed && !(frame_done && !frames_head_bypass)) |=>
      (wb_closed_count_q == wb_closed_count_prev_q + 3'd1))
  else $error("writeback close lost");

  // model frames open at the writeback, from the start at the fetch to the close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open_q <= '0;
    end else if (fc_fetch_start != wb_fc_closed) begin
      model_open_q <= fc_fetch_start ? model_open_q + 1'b1 : model_open_q - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_fetch_start |-> model_open_q < 4'(MODEL_FRAMES_OPEN))
  else $error("model frame started with four model frames open at the writeback");

  assert property (@(posedge clk) disable iff (!rst_n) wb_fc_closed |-> model_open_q != '0)
  else $error("writeback close without an open model frame");

  // fetch snapshot register against the slot that the parity selects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_written_q <= '0;
    end else if (snap_write) begin
      snap_written_q[seq_q[0]] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      snap_written_q[fetch_parity_q] |-> fc_fetch_snap == snap_q[fetch_parity_q])
  else $error("fetch snapshot differs from the slot of its parity");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_fetch_start |-> snap_written_q[fetch_parity_q])
  else $error("fetch start from a snapshot slot not written since reset");

  // pipeline and handshakes
  assert property (@(posedge clk) disable iff (!rst_n) stage_c_valid_q |-> out_push_ready)
  else $error("output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) !(fc_eng_valid && fc_out_valid))
  else $error("engine and bypass beats at once");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_eng_valid && !fc_eng_ready |=> fc_eng_valid && (eng_pix_stable == eng_pix_stable_prev_q))
  else $error("engine beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_out_valid && !fc_out_ready |=> fc_out_valid && (fc_out_pix == fc_out_pix_prev_q))
  else $error("bypass beat changed before it was taken");

  // output register
  assert property (@(posedge clk) disable iff (!rst_n) !(eng_valid_q && bypass_valid_q))
  else $error("output register holds an engine and a bypass beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_pop |-> !(eng_valid_q || bypass_valid_q) || out_take)
  else $error("output register overwritten before its beat was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      (eng_valid_q || bypass_valid_q) && !out_take |=> (eng_valid_q || bypass_valid_q)
      && (out_pix_q == out_pix_prev_q))
  else $error("output register beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_eng_valid |-> eng_valid_q && (fc_eng_ready == gate_fc_ready))
  else $error("engine handshake not passed through the snapshot hold");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_valid_q |-> fc_eng_map_init == (!out_pix_q.cut && map_init))
  else $error("registered map bit differs from the line map as it stands");

endmodule

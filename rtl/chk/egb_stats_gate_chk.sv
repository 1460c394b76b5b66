// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_stats_gate_chk
  import egb_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            sof_fire,
    input logic            stats_gate_start,
    input logic            denoise_gate_start,
    input logic      [1:0] ahead_q,
    input logic      [1:0] denoise_ahead_q,
    input logic            frame_parity,
    input egb_snap_t [1:0] fc_snap,
    input egb_snap_t [1:0] eng_snap
);

  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  logic [QUEUE-1:0][FRAME_SEQ_W-1:0] seq_q;
  logic [QUEUE-1:0] parity_q;
  logic [FRAME_SEQ_W-1:0] slot_seq;
  logic [FRAME_SEQ_W-1:0] denoise_slot_seq;
  logic [QUEUE_W-1:0] head_q;
  logic [QUEUE_W-1:0] denoise_head_q;
  logic [QUEUE_W-1:0] tail_q;

  // frames in engine order, with the sequence number their snapshot slot must still hold
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      denoise_head_q <= '0;
      tail_q <= '0;
    end else begin
      if (sof_fire) begin
        seq_q[tail_q] <= fc_snap[frame_parity].seq;
        parity_q[tail_q] <= frame_parity;
        tail_q <= tail_q + 1'b1;
      end
      if (stats_gate_start) begin
        head_q <= head_q + 1'b1;
      end
      if (denoise_gate_start) begin
        denoise_head_q <= denoise_head_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) ahead_q <= 2'd2 && denoise_ahead_q <= 2'd2)
  else $error("more than two frames ahead of the chain");

  assert property (@(posedge clk) disable iff (!rst_n) stats_gate_start |-> head_q != tail_q)
  else $error("chain started a frame that never entered the engine");

  // the slot is copied one clock before the pulse
  assign slot_seq = eng_snap[parity_q[head_q]].seq;

  assert property (@(posedge clk) disable iff (!rst_n)
      stats_gate_start && head_q != tail_q |-> $past(
      slot_seq
  ) == seq_q[head_q])
  else $error("chain unit latched a snapshot slot that was rewritten");

  // the blender as well
  assert property (@(posedge clk) disable iff (!rst_n)
      denoise_gate_start |-> denoise_head_q != tail_q)
  else $error("blender started a frame that never entered the engine");

  assign denoise_slot_seq = eng_snap[parity_q[denoise_head_q]].seq;

  assert property (@(posedge clk) disable iff (!rst_n)
      denoise_gate_start && denoise_head_q != tail_q |-> $past(
      denoise_slot_seq
  ) == seq_q[denoise_head_q])
  else $error("blender latched a snapshot slot that was rewritten");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{fc_snap, eng_snap};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_top egb_stats_gate_chk u_stats_gate_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .sof_fire          (u_frame_ctrl.u_stats_gate.sof_fire),
    .stats_gate_start  (stats_gate_start),
    .denoise_gate_start(denoise_gate_start),
    .ahead_q           (u_frame_ctrl.u_stats_gate.ahead_q),
    .denoise_ahead_q   (u_frame_ctrl.u_stats_gate.denoise_ahead_q),
    .frame_parity      (fc_eng_pix.parity),
    .fc_snap           (fc_snap),
    .eng_snap          (eng_snap)
);

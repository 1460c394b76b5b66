// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_stats_fork_chk
  import egb_pkg::*;
#(
    parameter int unsigned OUT_CREDITS = 64,
    parameter int unsigned PENDING_W   = 7
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        eng_out_valid,
    input egb_result_t                 eng_out_result,
    input logic                        entry_push_ready,
    input logic                        denoise_push_ready,
    input logic                        fork_eng_credit,
    input logic                        fork_shadow_valid,
    input logic                        shadow_fork_ready,
    input egb_result_t                 fork_shadow_result,
    input logic                        fork_denoise_valid,
    input logic                        denoise_fork_ready,
    input egb_result_t                 fork_denoise_result,
    input logic        [PENDING_W-1:0] shadow_pending_q,
    input logic        [PENDING_W-1:0] denoise_pending_q
);

  int   held_q;
  int   shadow_held_q;
  int   denoise_held_q;
  logic shadow_pop;
  logic denoise_pop;

  assign shadow_pop  = fork_shadow_valid && shadow_fork_ready;
  assign denoise_pop = fork_denoise_valid && denoise_fork_ready;

  // results held against the engine's credits, and in each queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
      shadow_held_q <= 0;
      denoise_held_q <= 0;
    end else begin
      held_q <= held_q + int'(eng_out_valid) - int'(fork_eng_credit);
      shadow_held_q <= shadow_held_q + int'(eng_out_valid) - int'(shadow_pop);
      denoise_held_q <= denoise_held_q + int'(eng_out_valid) - int'(denoise_pop);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_out_valid |-> entry_push_ready && denoise_push_ready)
  else $error("chain entry overflow, credit lost");

  assert property (@(posedge clk) disable iff (!rst_n) held_q >= 0 && held_q <= int'(OUT_CREDITS))
  else $error("more results held than credits");

  // a credit only for an entry that both queues have given up
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q >= shadow_held_q && held_q >= denoise_held_q)
  else $error("credit returned before both queues freed the entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_pending_q <= PENDING_W'(OUT_CREDITS) && denoise_pending_q <= PENDING_W'(OUT_CREDITS))
  else $error("freed entries beyond the credits");

  assert property (@(posedge clk) disable iff (!rst_n)
      fork_shadow_valid && !shadow_fork_ready |=> fork_shadow_valid && $stable(
      fork_shadow_result
  ))
  else $error("chain beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      fork_denoise_valid && !denoise_fork_ready |=> fork_denoise_valid && $stable(
      fork_denoise_result
  ))
  else $error("blender beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      fork_shadow_valid && !fork_shadow_result.cut && fork_shadow_result.pad |->
      !fork_shadow_result.fg)
  else $error("padding pixel entered the chain as foreground");

  // the blender's x and line are counted again, so they must follow the engine's
  localparam int unsigned RING_W = $clog2(OUT_CREDITS);

  logic [OUT_CREDITS-1:0][2*COORD_W-1:0] position_q;
  logic [RING_W-1:0] position_tail_q;
  logic [RING_W-1:0] position_head_q;
  logic [2*COORD_W-1:0] position_push;

  assign position_push = eng_out_result.cut ? '0 : {eng_out_result.line, eng_out_result.x};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_tail_q <= '0;
      position_head_q <= '0;
    end else begin
      if (eng_out_valid) begin
        position_q[position_tail_q] <= position_push;
        position_tail_q <= (position_tail_q == RING_W'(OUT_CREDITS - 1)) ? '0
            : position_tail_q + 1'b1;
      end
      if (denoise_pop) begin
        position_head_q <= (position_head_q == RING_W'(OUT_CREDITS - 1)) ? '0
            : position_head_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      denoise_pop |-> {fork_denoise_result.line, fork_denoise_result.x} ==
      position_q[position_head_q])
  else $error("blender beat at another position than the engine gave it");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{eng_out_result, fork_shadow_result, fork_denoise_result};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_stats_fork egb_stats_fork_chk #(
    .OUT_CREDITS(OUT_CREDITS),
    .PENDING_W  (PENDING_W)
) u_stats_fork_chk (.*);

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
    input logic                        entry_push_ready,
    input logic                        out_fork_credit,
    input logic                        fork_eng_credit,
    input logic                        fork_shadow_valid,
    input logic                        shadow_fork_ready,
    input egb_result_t                 fork_shadow_result,
    input logic        [PENDING_W-1:0] out_pending_q,
    input logic        [PENDING_W-1:0] chain_pending_q
);

  int held_q;

  // results held against the engine's credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + int'(eng_out_valid) - int'(fork_eng_credit);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) eng_out_valid |-> entry_push_ready)
  else $error("chain entry overflow, credit lost");

  assert property (@(posedge clk) disable iff (!rst_n) held_q >= 0 && held_q <= int'(OUT_CREDITS))
  else $error("more results held than credits");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_pending_q <= PENDING_W'(OUT_CREDITS) && chain_pending_q <= PENDING_W'(OUT_CREDITS))
  else $error("freed entries beyond the credits");

  assert property (@(posedge clk) disable iff (!rst_n)
      fork_shadow_valid && !shadow_fork_ready |=> fork_shadow_valid && $stable(
      fork_shadow_result
  ))
  else $error("chain beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      fork_shadow_valid && !fork_shadow_result.cut && fork_shadow_result.pad |->
      !fork_shadow_result.fg)
  else $error("padding pixel entered the chain as foreground");

  // the credit pulse of the output stage is checked with that unit
  logic unused_fields;
  assign unused_fields = out_fork_credit;

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_stats_fork egb_stats_fork_chk #(
    .OUT_CREDITS(OUT_CREDITS),
    .PENDING_W  (PENDING_W)
) u_stats_fork_chk (.*);

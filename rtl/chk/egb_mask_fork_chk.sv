// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_mask_fork_chk
  import egb_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          morph_mask_valid,
    input logic          mask_morph_ready,
    input egb_mask_pix_t morph_mask_pix,
    input logic          mask_stats_valid,
    input logic          stats_mask_ready,
    input egb_mask_pix_t mask_stats_pix,
    input logic          mask_denoise_valid,
    input logic          denoise_mask_ready,
    input egb_mask_pix_t mask_denoise_pix,
    input logic          stats_done_q,
    input logic          denoise_done_q
);

  logic morph_take;
  logic stats_take;
  logic denoise_take;
  logic [31:0] morph_count_q;
  logic [31:0] stats_count_q;
  logic [31:0] denoise_count_q;

  assign morph_take   = morph_mask_valid && mask_morph_ready;
  assign stats_take   = mask_stats_valid && stats_mask_ready;
  assign denoise_take = mask_denoise_valid && denoise_mask_ready;

  // beats taken on each side since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      morph_count_q   <= '0;
      stats_count_q   <= '0;
      denoise_count_q <= '0;
    end else begin
      morph_count_q   <= morph_count_q + 32'(morph_take);
      stats_count_q   <= stats_count_q + 32'(stats_take);
      denoise_count_q <= denoise_count_q + 32'(denoise_take);
    end
  end

  // handshakes
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !mask_stats_valid && !mask_denoise_valid)
  else $error("valid in reset");

  assert property (@(posedge clk) disable iff (!rst_n)
      morph_mask_valid && !mask_morph_ready |=> morph_mask_valid && $stable(
      morph_mask_pix
  ))
  else $error("morphology beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_stats_valid && !stats_mask_ready |=> mask_stats_valid && $stable(
      mask_stats_pix
  ))
  else $error("statistics beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_denoise_valid && !denoise_mask_ready |=> mask_denoise_valid && $stable(
      mask_denoise_pix
  ))
  else $error("blender beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!mask_stats_valid || (mask_stats_pix == morph_mask_pix)) &&
      (!mask_denoise_valid || (mask_denoise_pix == morph_mask_pix)))
  else $error("beat differs from the morphology's");

  // no beat lost or sent twice: a side is at most the current beat ahead of the input
  assert property (@(posedge clk) disable iff (!rst_n)
      (stats_count_q - morph_count_q == 32'(stats_done_q)) &&
      (denoise_count_q - morph_count_q == 32'(denoise_done_q)))
  else $error("beats out differ from beats in");

  assert property (@(posedge clk) disable iff (!rst_n)
      morph_take |-> (stats_count_q + 32'(stats_take) == morph_count_q + 1) &&
      (denoise_count_q + 32'(denoise_take) == morph_count_q + 1))
  else $error("beat left the input before both sides took it");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_mask_fork egb_mask_fork_chk u_mask_fork_chk (.*);

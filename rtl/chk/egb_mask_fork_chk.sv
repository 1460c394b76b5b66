// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_mask_fork_chk
  import egb_pkg::*;
#(
    parameter int unsigned SKID_DEPTH   = 2,
    parameter int unsigned SKID_COUNT_W = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             morph_mask_valid,
    input logic                             mask_morph_ready,
    input egb_mask_pix_t                    morph_mask_pix,
    input logic                             mask_stats_valid,
    input logic                             stats_mask_ready,
    input egb_mask_pix_t                    mask_stats_pix,
    input logic                             mask_denoise_valid,
    input logic                             denoise_mask_ready,
    input egb_mask_pix_t                    mask_denoise_pix,
    input logic                             head_valid,
    input logic                             head_pop,
    input egb_mask_pix_t                    head_pix,
    input logic          [SKID_COUNT_W-1:0] head_count,
    input logic                             stats_done_q,
    input logic                             denoise_done_q
);

  localparam int unsigned REF_DEPTH = 4;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);

  logic morph_take;
  logic stats_take;
  logic denoise_take;
  logic [31:0] morph_count_q;
  logic [31:0] pop_count_q;
  logic [31:0] stats_count_q;
  logic [31:0] denoise_count_q;
  egb_mask_pix_t ref_q[REF_DEPTH];
  egb_mask_pix_t ref_head;

  assign morph_take   = morph_mask_valid && mask_morph_ready;
  assign stats_take   = mask_stats_valid && stats_mask_ready;
  assign denoise_take = mask_denoise_valid && denoise_mask_ready;
  assign ref_head     = ref_q[pop_count_q[REF_W-1:0]];

  // beats taken on each side since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      morph_count_q   <= '0;
      pop_count_q     <= '0;
      stats_count_q   <= '0;
      denoise_count_q <= '0;
    end else begin
      morph_count_q   <= morph_count_q + 32'(morph_take);
      pop_count_q     <= pop_count_q + 32'(head_pop);
      stats_count_q   <= stats_count_q + 32'(stats_take);
      denoise_count_q <= denoise_count_q + 32'(denoise_take);
    end
  end

  // beats in the order taken from the morphology
  always_ff @(posedge clk) begin
    if (morph_take) begin
      ref_q[morph_count_q[REF_W-1:0]] <= morph_mask_pix;
    end
  end

  // handshakes
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !mask_stats_valid && !mask_denoise_valid && (head_count == '0))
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

  // skid buffer
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_count <= SKID_COUNT_W'(SKID_DEPTH)) &&
      (morph_count_q - pop_count_q == 32'(head_count)))
  else $error("skid buffer overflow or count differs from beats in and out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (mask_morph_ready == (head_count != SKID_COUNT_W'(SKID_DEPTH))) &&
      (head_valid == (head_count != '0)))
  else $error("ready or valid not formed from the skid buffer count");

  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> (head_pix == ref_head))
  else $error("skid buffer head differs from the morphology's beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      (!mask_stats_valid || (mask_stats_pix == head_pix)) &&
      (!mask_denoise_valid || (mask_denoise_pix == head_pix)))
  else $error("beat differs from the skid buffer head");

  // no beat lost or sent twice: a side is at most the current head ahead of the pops
  assert property (@(posedge clk) disable iff (!rst_n)
      (stats_count_q - pop_count_q == 32'(stats_done_q)) &&
      (denoise_count_q - pop_count_q == 32'(denoise_done_q)))
  else $error("beats out differ from beats in");

  assert property (@(posedge clk) disable iff (!rst_n)
      head_pop |-> (stats_count_q + 32'(stats_take) == pop_count_q + 1) &&
      (denoise_count_q + 32'(denoise_take) == pop_count_q + 1))
  else $error("beat left the skid buffer before both sides took it");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_mask_fork egb_mask_fork_chk #(
    .SKID_DEPTH  (SKID_DEPTH),
    .SKID_COUNT_W(SKID_COUNT_W)
) u_mask_fork_chk (.*);

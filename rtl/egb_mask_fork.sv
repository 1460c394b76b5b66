module egb_mask_fork
  import egb_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          morph_mask_valid,
    output logic          mask_morph_ready,
    input  egb_mask_pix_t morph_mask_pix,
    output logic          mask_stats_valid,
    input  logic          stats_mask_ready,
    output egb_mask_pix_t mask_stats_pix,
    output logic          mask_denoise_valid,
    input  logic          denoise_mask_ready,
    output egb_mask_pix_t mask_denoise_pix
);

  logic stats_done_q;
  logic denoise_done_q;
  logic stats_take;
  logic denoise_take;
  logic morph_take;

  // each side takes the beat once, the input lets it go when both have
  assign mask_stats_valid = morph_mask_valid && !stats_done_q;
  assign mask_denoise_valid = morph_mask_valid && !denoise_done_q;
  assign mask_stats_pix = morph_mask_pix;
  assign mask_denoise_pix = morph_mask_pix;

  assign stats_take = mask_stats_valid && stats_mask_ready;
  assign denoise_take = mask_denoise_valid && denoise_mask_ready;
  assign mask_morph_ready = (stats_done_q || stats_mask_ready)
      && (denoise_done_q || denoise_mask_ready);
  assign morph_take = morph_mask_valid && mask_morph_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_done_q   <= 1'b0;
      denoise_done_q <= 1'b0;
    end else if (morph_take) begin
      stats_done_q   <= 1'b0;
      denoise_done_q <= 1'b0;
    end else begin
      stats_done_q   <= stats_done_q || stats_take;
      denoise_done_q <= denoise_done_q || denoise_take;
    end
  end

endmodule

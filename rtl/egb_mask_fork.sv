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

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  logic head_valid;
  logic head_pop;
  egb_mask_pix_t head_pix;
  // only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SKID_COUNT_W-1:0] head_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stats_done_q;
  logic denoise_done_q;
  logic stats_take;
  logic denoise_take;

  // skid buffer, so the ready toward the morphology leaves the count flops
  egb_fifo #(
      .WIDTH($bits(egb_mask_pix_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(morph_mask_valid),
      .push_ready(mask_morph_ready),
      .push_data (morph_mask_pix),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head_pix),
      .count     (head_count)
  );

  // each side takes the head once, the head leaves when both have
  assign mask_stats_valid = head_valid && !stats_done_q;
  assign mask_denoise_valid = head_valid && !denoise_done_q;
  assign mask_stats_pix = head_pix;
  assign mask_denoise_pix = head_pix;

  assign stats_take = mask_stats_valid && stats_mask_ready;
  assign denoise_take = mask_denoise_valid && denoise_mask_ready;
  assign head_pop = head_valid && (stats_done_q || stats_mask_ready)
      && (denoise_done_q || denoise_mask_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_done_q   <= 1'b0;
      denoise_done_q <= 1'b0;
    end else if (head_pop) begin
      stats_done_q   <= 1'b0;
      denoise_done_q <= 1'b0;
    end else begin
      stats_done_q   <= stats_done_q || stats_take;
      denoise_done_q <= denoise_done_q || denoise_take;
    end
  end

endmodule

module tb_shadow_top
  import egb_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic               in_cut,
    input  logic               in_sof,
    input  logic               in_eol,
    input  logic               in_eof,
    input  logic               in_pad,
    input  logic               in_parity,
    input  logic [COORD_W-1:0] in_x,
    input  logic [COORD_W-1:0] in_line,
    input  logic               in_fg,
    input  logic [  PIX_W-1:0] in_luma,
    input  logic [  PIX_W-1:0] in_chroma,
    input  logic [       11:0] in_mu_rank0,
    input  logic [       11:0] in_cmu_cb,
    input  logic [       11:0] in_cmu_cr,
    input  logic [       31:0] in_noise,
    input  logic [COORD_W-1:0] snap_width0,
    input  logic [COORD_W-1:0] snap_width1,
    input  logic [COORD_W-1:0] snap_height0,
    input  logic [COORD_W-1:0] snap_height1,
    input  logic [        1:0] snap_color,
    input  logic [        1:0] snap_enable,
    input  logic [        7:0] snap_lo0,
    input  logic [        7:0] snap_lo1,
    input  logic [        7:0] snap_hi0,
    input  logic [        7:0] snap_hi1,
    input  logic [        7:0] snap_limit0,
    input  logic [        7:0] snap_limit1,
    output logic               out_valid,
    input  logic               out_ready,
    output logic               out_cut,
    output logic               out_sof,
    output logic               out_eol,
    output logic               out_eof,
    output logic               out_pad,
    output logic               out_parity,
    output logic [COORD_W-1:0] out_x,
    output logic [COORD_W-1:0] out_line,
    output logic               out_fg,
    output logic               out_shadow,
    output logic               idle
);

  egb_result_t in_result;
  egb_snap_t [1:0] snap;
  egb_class_t out_pix;

  // fields that the unit does not use carry noise
  always_comb begin
    in_result = '0;
    in_result.cut = in_cut;
    in_result.sof = in_sof;
    in_result.eol = in_eol;
    in_result.eof = in_eof;
    in_result.pad = in_pad;
    in_result.parity = in_parity;
    in_result.zone_hit = in_noise[15:0];
    in_result.x = in_x;
    in_result.line = in_line;
    in_result.fg = in_fg;
    in_result.matched = in_noise[16];
    in_result.match_rank = in_noise[18:17];
    in_result.mu_match = in_noise[30:19];
    in_result.mu_rank0 = in_mu_rank0;
    in_result.cmu_cb = in_cmu_cb;
    in_result.cmu_cr = in_cmu_cr;
    in_result.confidence = in_noise[7:0];
    in_result.luma = in_luma;
    in_result.chroma = in_chroma;
    snap = '0;
    snap[0].cfg.width = snap_width0;
    snap[1].cfg.width = snap_width1;
    snap[0].cfg.height = snap_height0;
    snap[1].cfg.height = snap_height1;
    snap[0].cfg.color = snap_color[0];
    snap[1].cfg.color = snap_color[1];
    snap[0].cfg.shadow_en = snap_enable[0];
    snap[1].cfg.shadow_en = snap_enable[1];
    snap[0].cfg.shadow_lo = snap_lo0;
    snap[1].cfg.shadow_lo = snap_lo1;
    snap[0].cfg.shadow_hi = snap_hi0;
    snap[1].cfg.shadow_hi = snap_hi1;
    snap[0].cfg.shadow_chroma = snap_limit0;
    snap[1].cfg.shadow_chroma = snap_limit1;
    snap[0].seq = 8'd0;
    snap[1].seq = 8'd1;
  end

  egb_shadow u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .res_shadow_valid  (in_valid),
      .shadow_res_ready  (in_ready),
      .res_shadow_result (in_result),
      .eng_snap          (snap),
      .shadow_morph_valid(out_valid),
      .morph_shadow_ready(out_ready),
      .shadow_morph_pix  (out_pix),
      .shadow_idle       (idle)
  );

  assign out_cut = out_pix.cut;
  assign out_sof = out_pix.sof;
  assign out_eol = out_pix.eol;
  assign out_eof = out_pix.eof;
  assign out_pad = out_pix.pad;
  assign out_parity = out_pix.parity;
  assign out_x = out_pix.x;
  assign out_line = out_pix.line;
  assign out_fg = out_pix.fg;
  assign out_shadow = out_pix.shadow;

endmodule

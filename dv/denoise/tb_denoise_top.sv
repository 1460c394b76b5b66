module tb_denoise_top
  import egb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   res_valid,
    output logic                   res_ready,
    input  logic                   res_cut,
    input  logic                   res_sof,
    input  logic                   res_eol,
    input  logic                   res_eof,
    input  logic                   res_pad,
    input  logic                   res_parity,
    input  logic [    COORD_W-1:0] res_x,
    input  logic [    COORD_W-1:0] res_line,
    input  logic                   res_matched,
    input  logic                   res_near,
    input  logic [            7:0] res_confidence,
    input  logic [      PIX_W-1:0] res_luma,
    input  logic [      PIX_W-1:0] res_chroma,
    input  logic [           11:0] res_mu_match,
    input  logic [           11:0] res_mu_rank0,
    input  logic [           11:0] res_cmu_cb,
    input  logic [           11:0] res_cmu_cr,
    input  logic [           18:0] res_noise,
    input  logic                   mask_valid,
    output logic                   mask_ready,
    input  logic                   mask_cut,
    input  logic                   mask_sof,
    input  logic                   mask_eol,
    input  logic                   mask_eof,
    input  logic                   mask_parity,
    input  logic [    COORD_W-1:0] mask_x,
    input  logic [    COORD_W-1:0] mask_line,
    input  logic [    CLASS_W-1:0] mask_cls,
    input  logic [    COORD_W-1:0] snap_width0,
    input  logic [    COORD_W-1:0] snap_width1,
    input  logic [    COORD_W-1:0] snap_height0,
    input  logic [    COORD_W-1:0] snap_height1,
    input  logic [            1:0] snap_color,
    input  logic [            3:0] snap_strength0,
    input  logic [            3:0] snap_strength1,
    output logic                   out_tvalid,
    input  logic                   out_tready,
    output logic [AXIS_DATA_W-1:0] out_tdata,
    output logic                   out_tuser,
    output logic                   out_tlast,
    output logic                   out_eof,
    output logic                   idle,
    output logic                   gate_start,
    output logic                   mask_inner_ready,
    output logic                   mask_inner_first,
    output logic                   mask_skid_empty
);

  egb_result_t res_result;
  egb_mask_pix_t mask_pix;
  egb_snap_t [1:0] snap;

  // fields that the unit does not use carry noise
  always_comb begin
    res_result = '0;
    res_result.cut = res_cut;
    res_result.sof = res_sof;
    res_result.eol = res_eol;
    res_result.eof = res_eof;
    res_result.pad = res_pad;
    res_result.parity = res_parity;
    res_result.zone_hit = res_noise[15:0];
    res_result.x = res_x;
    res_result.line = res_line;
    res_result.fg = res_noise[16];
    res_result.matched = res_matched;
    res_result.near_rank0 = res_near;
    res_result.match_rank = res_noise[18:17];
    res_result.mu_match = res_mu_match;
    res_result.mu_rank0 = res_mu_rank0;
    res_result.cmu_cb = res_cmu_cb;
    res_result.cmu_cr = res_cmu_cr;
    res_result.confidence = res_confidence;
    res_result.luma = res_luma;
    res_result.chroma = res_chroma;
    mask_pix = '0;
    mask_pix.cut = mask_cut;
    mask_pix.sof = mask_sof;
    mask_pix.eol = mask_eol;
    mask_pix.eof = mask_eof;
    mask_pix.parity = mask_parity;
    mask_pix.x = mask_x;
    mask_pix.line = mask_line;
    mask_pix.cls = mask_cls;
    snap = '0;
    snap[0].cfg.width = snap_width0;
    snap[1].cfg.width = snap_width1;
    snap[0].cfg.height = snap_height0;
    snap[1].cfg.height = snap_height1;
    snap[0].cfg.color = snap_color[0];
    snap[1].cfg.color = snap_color[1];
    snap[0].cfg.denoise_strength = snap_strength0;
    snap[1].cfg.denoise_strength = snap_strength1;
    snap[0].seq = 8'd0;
    snap[1].seq = 8'd1;
  end

  egb_denoise u_denoise (
      .clk                (clk),
      .rst_n              (rst_n),
      .res_denoise_valid  (res_valid),
      .denoise_res_ready  (res_ready),
      .res_denoise_result (res_result),
      .mask_denoise_valid (mask_valid),
      .denoise_mask_ready (mask_ready),
      .mask_denoise_pix   (mask_pix),
      .eng_snap           (snap),
      .m_axis_video_tvalid(out_tvalid),
      .m_axis_video_tready(out_tready),
      .m_axis_video_tdata (out_tdata),
      .m_axis_video_tuser (out_tuser),
      .m_axis_video_tlast (out_tlast),
      .denoise_fc_eof     (out_eof),
      .denoise_idle       (idle),
      .denoise_gate_start (gate_start)
  );

  // the class side behind its skid buffer, for the hold-off figure
  assign mask_inner_ready = u_denoise.mask_ready;
  assign mask_inner_first = u_denoise.mask_valid && u_denoise.mask_pix.sof;
  assign mask_skid_empty  = (u_denoise.mask_count == '0);

endmodule

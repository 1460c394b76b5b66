module tb_morph_top
  import egb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    output logic                   in_ready,
    input  logic                   in_cut,
    input  logic                   in_sof,
    input  logic                   in_eol,
    input  logic                   in_eof,
    input  logic                   in_pad,
    input  logic                   in_parity,
    input  logic [    COORD_W-1:0] in_x,
    input  logic [    COORD_W-1:0] in_line,
    input  logic                   in_fg,
    input  logic                   in_shadow,
    input  logic [    COORD_W-1:0] snap_width0,
    input  logic [    COORD_W-1:0] snap_width1,
    input  logic [    COORD_W-1:0] snap_height0,
    input  logic [    COORD_W-1:0] snap_height1,
    input  logic [            1:0] snap_5x5,
    input  logic [FRAME_SEQ_W-1:0] snap_seq0,
    input  logic [FRAME_SEQ_W-1:0] snap_seq1,
    output logic                   out_valid,
    input  logic                   out_ready,
    output logic                   out_cut,
    output logic                   out_sof,
    output logic                   out_eol,
    output logic                   out_eof,
    output logic                   out_parity,
    output logic [    COORD_W-1:0] out_x,
    output logic [    COORD_W-1:0] out_line,
    output logic [    CLASS_W-1:0] out_cls,
    output logic                   idle
);

  egb_class_t in_pix;
  egb_snap_t [1:0] snap;
  egb_mask_pix_t out_pix;

  always_comb begin
    in_pix = '0;
    in_pix.cut = in_cut;
    in_pix.sof = in_sof;
    in_pix.eol = in_eol;
    in_pix.eof = in_eof;
    in_pix.pad = in_pad;
    in_pix.parity = in_parity;
    in_pix.x = in_x;
    in_pix.line = in_line;
    in_pix.fg = in_fg;
    in_pix.shadow = in_shadow;
    snap = '0;
    snap[0].cfg.width = snap_width0;
    snap[1].cfg.width = snap_width1;
    snap[0].cfg.height = snap_height0;
    snap[1].cfg.height = snap_height1;
    snap[0].cfg.morph_5x5 = snap_5x5[0];
    snap[1].cfg.morph_5x5 = snap_5x5[1];
    snap[0].seq = snap_seq0;
    snap[1].seq = snap_seq1;
  end

  egb_morph u_morph (
      .clk              (clk),
      .rst_n            (rst_n),
      .cls_morph_valid  (in_valid),
      .morph_cls_ready  (in_ready),
      .cls_morph_pix    (in_pix),
      .eng_snap         (snap),
      .morph_stats_valid(out_valid),
      .stats_morph_ready(out_ready),
      .morph_stats_pix  (out_pix),
      .morph_idle       (idle)
  );

  assign out_cut = out_pix.cut;
  assign out_sof = out_pix.sof;
  assign out_eol = out_pix.eol;
  assign out_eof = out_pix.eof;
  assign out_parity = out_pix.parity;
  assign out_x = out_pix.x;
  assign out_line = out_pix.line;
  assign out_cls = out_pix.cls;

endmodule

module tb_hdr_model_top
  import egb_pkg::*;
  import egb_hdr_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               long_valid,
    output logic                               long_ready,
    input  logic [            AXIS_DATA_W-1:0] long_data,
    input  logic                               long_user,
    input  logic                               long_last,
    input  logic                               short_valid,
    output logic                               short_ready,
    input  logic [            AXIS_DATA_W-1:0] short_data,
    input  logic                               short_user,
    input  logic                               short_last,
    input  logic                               cfg_enable,
    input  logic [            HDR_RATIO_W-1:0] cfg_ratio,
    input  logic [                  PIX_W-1:0] cfg_knee,
    input  logic [            HDR_SLOPE_W-1:0] cfg_slope,
    input  logic [            HDR_GHOST_W-1:0] cfg_ghost,
    input  logic [   HDR_KNOTS*HDR_KNOT_W-1:0] cfg_curve,
    input  logic                               hold,
    output logic                               out_valid,
    output logic [            AXIS_DATA_W-1:0] out_data,
    output logic                               out_user,
    output logic                               out_last,
    output logic                               out_merged,
    output logic [$bits(egb_hdr_events_t)-1:0] events
);

  localparam int unsigned Width = 64;
  localparam int unsigned Lines = 4;

  egb_hdr_cfg_t regs_hdr_cfg;
  egb_hdr_events_t hdr_regs_events;

  always_comb begin
    regs_hdr_cfg.enable = cfg_enable;
    regs_hdr_cfg.ratio  = cfg_ratio;
    regs_hdr_cfg.knee   = cfg_knee;
    regs_hdr_cfg.slope  = cfg_slope;
    regs_hdr_cfg.ghost  = cfg_ghost;
    regs_hdr_cfg.curve  = cfg_curve;
  end

  egb_hdr #(
      .MAX_WIDTH(Width),
      .HDR_LINES(Lines)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_video_tvalid(long_valid),
      .s_axis_video_tready(long_ready),
      .s_axis_video_tdata (long_data),
      .s_axis_video_tuser (long_user),
      .s_axis_video_tlast (long_last),
      .s_axis_short_tvalid(short_valid),
      .s_axis_short_tready(short_ready),
      .s_axis_short_tdata (short_data),
      .s_axis_short_tuser (short_user),
      .s_axis_short_tlast (short_last),
      .regs_hdr_cfg       (regs_hdr_cfg),
      .regs_hold          (hold),
      .hdr_fc_valid       (out_valid),
      .hdr_fc_data        (out_data),
      .hdr_fc_user        (out_user),
      .hdr_fc_last        (out_last),
      .hdr_fc_merged      (out_merged),
      /* verilator lint_off PINCONNECTEMPTY */
      .hdr_fc_sof_held    (),
      /* verilator lint_on PINCONNECTEMPTY */
      .hdr_regs_events    (hdr_regs_events)
  );

  assign events = hdr_regs_events;

endmodule

module line_map_pair
  import egb_pkg::*;
(
    input logic                             clk,
    input logic                             reset_request,
    input logic                             s_axis_video_tvalid,
    input logic           [AXIS_DATA_W-1:0] s_axis_video_tdata,
    input logic                             s_axis_video_tuser,
    input logic                             s_axis_video_tlast,
    input egb_cfg_t                         regs_cfg,
    input logic                             fc_eng_ready,
    input logic                             fetch_fc_idle,
    input logic                             wb_fc_line_valid,
    input egb_line_done_t                   wb_fc_line,
    input logic                             wb_fc_closed,
    input logic                             fc_out_ready,
    input logic                             out_fc_idle,
    input logic                             eng_fc_idle,
    input logic                             out_fc_eof,
    input logic           [    COORD_W-1:0] line_choice
);

  logic rst_n;
  logic started_q = 1'b0;
  logic fc_eng_valid;
  logic mutant_init;
  logic invalidated_q;
  logic [COORD_W-1:0] line_q;
  logic line_in_map;

  // reset in the first cycle, and again whenever requested
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  egb_frame_ctrl u_design (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_video_tvalid(s_axis_video_tvalid),
      .s_axis_video_tready(),
      .s_axis_video_tdata (s_axis_video_tdata),
      .s_axis_video_tuser (s_axis_video_tuser),
      .s_axis_video_tlast (s_axis_video_tlast),
      .fc_regs_commit     (),
      .regs_cfg           (regs_cfg),
      .fc_snap            (),
      .fc_eng_valid       (fc_eng_valid),
      .fc_eng_ready       (fc_eng_ready),
      .fc_eng_pix         (),
      .fc_fetch_start     (),
      .fc_fetch_snap      (),
      .fc_fetch_prev_cut  (),
      .fetch_fc_idle      (fetch_fc_idle),
      .wb_fc_line_valid   (wb_fc_line_valid),
      .wb_fc_line         (wb_fc_line),
      .wb_fc_closed       (wb_fc_closed),
      .fc_out_valid       (),
      .fc_out_ready       (fc_out_ready),
      .fc_out_pix         (),
      .out_fc_idle        (out_fc_idle),
      .eng_fc_idle        (eng_fc_idle),
      .out_fc_eof         (out_fc_eof),
      .fc_regs_overflow   (),
      .fc_regs_short_line (),
      .fc_regs_long_line  (),
      .fc_regs_extra_line (),
      .fc_regs_cut_frame  (),
      .fc_regs_frame_start(),
      .fc_regs_frame_done ()
  );

  // the faulty map sees exactly the inputs of the design's own map
  egb_line_map_mutant u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .invalidate      (u_design.u_line_map.invalidate),
      .invalidate_seq  (u_design.u_line_map.invalidate_seq),
      .frame_seq       (u_design.u_line_map.frame_seq),
      .wb_fc_line_valid(wb_fc_line_valid),
      .wb_fc_line      (wb_fc_line),
      .lookup_line     (u_design.u_line_map.lookup_line),
      .lookup_init     (mutant_init)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalidated_q <= 1'b0;
    end else if (u_design.u_line_map.invalidate) begin
      invalidated_q <= 1'b1;
    end
  end

  // one line, any value held from reset, stands for every line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_q <= line_choice;
    end
  end

  assign line_in_map = (line_q < COORD_W'(MAX_HEIGHT));

  always_comb begin
    if (rst_n) begin
      engine_after_invalidate : assert (!fc_eng_valid || invalidated_q);
      init_equal : assert (!invalidated_q || (u_design.u_line_map.lookup_line != line_q) ||
          (mutant_init == u_design.u_line_map.lookup_init));

      // strengthening for the induction
      bits_equal : assert (!invalidated_q || !line_in_map ||
          (u_mutant.map_q[line_q] == u_design.u_line_map.map_q[line_q]));
      guards_equal : assert (!invalidated_q ||
          (u_mutant.guard_q == u_design.u_line_map.guard_q) &&
          (u_mutant.guard_seq_q == u_design.u_line_map.guard_seq_q));
    end
  end

endmodule

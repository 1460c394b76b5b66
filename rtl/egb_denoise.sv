module egb_denoise
  import egb_pkg::*;
  import egb_denoise_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            res_denoise_valid,
    output logic                            denoise_res_ready,
    input  egb_result_t                     res_denoise_result,
    input  logic                            mask_denoise_valid,
    output logic                            denoise_mask_ready,
    input  egb_mask_pix_t                   mask_denoise_pix,
    // only the blender's settings are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_snap_t     [            1:0] eng_snap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            m_axis_video_tvalid,
    input  logic                            m_axis_video_tready,
    output logic          [AXIS_DATA_W-1:0] m_axis_video_tdata,
    output logic                            m_axis_video_tuser,
    output logic                            m_axis_video_tlast,
    output logic                            denoise_fc_eof,
    output logic                            denoise_idle,
    output logic                            denoise_gate_start
);

  localparam int unsigned DELAY_DEPTH = 9 * MAX_WIDTH;
  localparam int unsigned DELAY_COUNT_W = $clog2(DELAY_DEPTH + 1);
  localparam int unsigned PAIR_DEPTH = 8;
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // input skid buffers
  typedef struct packed {
    egb_denoise_settings_t settings;
    egb_result_t           result;
  } res_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  egb_cfg_t push_cfg;  // only the blender's own settings are read
  /* verilator lint_on UNUSEDSIGNAL */
  res_entry_t res_push;
  res_entry_t res_head;
  logic res_open_q;
  logic res_valid;
  logic res_ready;
  egb_result_t res_result;
  egb_denoise_settings_t res_settings;
  logic [SKID_COUNT_W-1:0] res_count;
  logic mask_valid;
  logic mask_ready;
  egb_mask_pix_t mask_pix;
  logic [SKID_COUNT_W-1:0] mask_count;

  // candidates
  logic window_delay_valid;
  egb_denoise_cand_t window_delay_cand;
  // positions travel beside the candidates for the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [COORD_W-1:0] window_delay_x;
  logic [COORD_W-1:0] window_delay_line;
  logic delay_full;
  logic mix_meet;
  logic [COORD_W-1:0] mix_meet_x;
  logic [COORD_W-1:0] mix_meet_line;
  logic mix_meet_marker;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DELAY_COUNT_W-1:0] delay_count;
  logic delay_mix_valid;
  logic mix_delay_ready;
  logic [CAND_W-1:0] delay_mix_data;
  logic window_idle;

  // classes
  logic mask_pair_valid;
  egb_denoise_pair_t mask_pair;
  logic [PAIR_COUNT_W-1:0] pair_count;
  logic mask_mix_valid;
  logic mix_mask_ready;
  logic [$bits(egb_denoise_pair_t)-1:0] mask_mix_data;
  logic mask_idle;
  // the credit count keeps the queue from filling, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic pair_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // output
  logic mix_out_valid;
  egb_denoise_beat_t mix_out_beat;
  logic mix_out_cut_eof;
  logic out_mix_room;
  logic out_mix_empty;
  logic mix_idle;

  // Both inputs enter two-entry skid buffers, so the readys toward the chain
  // entry and the mask fork leave count flops. A result takes its frame's
  // settings along, so the snapshot slot is free once the first result is in.
  assign push_cfg = eng_snap[res_denoise_result.parity].cfg;
  assign res_push = '{
          settings: '{
              width: push_cfg.width,
              height: push_cfg.height,
              color: push_cfg.color,
              strength: push_cfg.denoise_strength
          },
          result: res_denoise_result
      };

  egb_fifo #(
      .WIDTH($bits(res_entry_t)),
      .DEPTH(SKID_DEPTH)
  ) u_res_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(res_denoise_valid),
      .push_ready(denoise_res_ready),
      .push_data (res_push),
      .pop_valid (res_valid),
      .pop_ready (res_ready),
      .pop_data  (res_head),
      .count     (res_count)
  );

  assign res_result   = res_head.result;
  assign res_settings = res_head.settings;

  // settings copied with a frame's first result, pixel or lone cut marker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_open_q <= 1'b0;
      denoise_gate_start <= 1'b0;
    end else begin
      denoise_gate_start <= res_denoise_valid && denoise_res_ready && !res_open_q;
      if (res_denoise_valid && denoise_res_ready) begin
        res_open_q <= !res_denoise_result.cut && !res_denoise_result.eof;
      end
    end
  end

  egb_fifo #(
      .WIDTH($bits(egb_mask_pix_t)),
      .DEPTH(SKID_DEPTH)
  ) u_mask_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mask_denoise_valid),
      .push_ready(denoise_mask_ready),
      .push_data (mask_denoise_pix),
      .pop_valid (mask_valid),
      .pop_ready (mask_ready),
      .pop_data  (mask_pix),
      .count     (mask_count)
  );

  egb_denoise_window #(
      .MAX_WIDTH  (MAX_WIDTH),
      .DELAY_DEPTH(DELAY_DEPTH)
  ) u_window (
      .clk               (clk),
      .rst_n             (rst_n),
      .res_denoise_valid (res_valid),
      .denoise_res_ready (res_ready),
      .res_denoise_result(res_result),
      .res_settings      (res_settings),
      .delay_count       (delay_count),
      .window_delay_valid(window_delay_valid),
      .window_delay_cand (window_delay_cand),
      .window_delay_x    (window_delay_x),
      .window_delay_line (window_delay_line),
      .window_idle       (window_idle)
  );

  // delay line
  egb_input_fifo #(
      .ENTRY_W(CAND_W),
      .DEPTH  (DELAY_DEPTH)
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(window_delay_valid),
      .push_data (window_delay_cand),
      .push_full (delay_full),
      .pop_valid (delay_mix_valid),
      .pop_ready (mix_delay_ready),
      .pop_data  (delay_mix_data),
      .count     (delay_count)
  );

  egb_denoise_mask #(
      .MAX_WIDTH (MAX_WIDTH),
      .PAIR_DEPTH(PAIR_DEPTH)
  ) u_mask (
      .clk               (clk),
      .rst_n             (rst_n),
      .mask_denoise_valid(mask_valid),
      .denoise_mask_ready(mask_ready),
      .mask_denoise_pix  (mask_pix),
      .pair_count        (pair_count),
      .mask_mix_valid    (mask_pair_valid),
      .mask_mix_pair     (mask_pair),
      .mask_idle         (mask_idle)
  );

  egb_fifo #(
      .WIDTH($bits(egb_denoise_pair_t)),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mask_pair_valid),
      .push_ready(pair_push_ready),
      .push_data (mask_pair),
      .pop_valid (mask_mix_valid),
      .pop_ready (mix_mask_ready),
      .pop_data  (mask_mix_data),
      .count     (pair_count)
  );

  egb_denoise_mix u_mix (
      .clk            (clk),
      .rst_n          (rst_n),
      .mask_mix_valid (mask_mix_valid),
      .mix_mask_ready (mix_mask_ready),
      .mask_mix_pair  (mask_mix_data),
      .delay_mix_valid(delay_mix_valid),
      .mix_delay_ready(mix_delay_ready),
      .delay_mix_cand (delay_mix_data),
      .out_mix_room   (out_mix_room),
      .out_mix_empty  (out_mix_empty),
      .mix_out_valid  (mix_out_valid),
      .mix_out_beat   (mix_out_beat),
      .mix_out_cut_eof(mix_out_cut_eof),
      .mix_idle       (mix_idle),
      .mix_meet       (mix_meet),
      .mix_meet_x     (mix_meet_x),
      .mix_meet_line  (mix_meet_line),
      .mix_meet_marker(mix_meet_marker)
  );

  egb_denoise_out #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .mix_out_valid      (mix_out_valid),
      .mix_out_beat       (mix_out_beat),
      .mix_out_cut_eof    (mix_out_cut_eof),
      .out_mix_room       (out_mix_room),
      .out_mix_empty      (out_mix_empty),
      .m_axis_video_tvalid(m_axis_video_tvalid),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (m_axis_video_tdata),
      .m_axis_video_tuser (m_axis_video_tuser),
      .m_axis_video_tlast (m_axis_video_tlast),
      .denoise_fc_eof     (denoise_fc_eof)
  );

  assign denoise_idle = (res_count == '0) && (mask_count == '0) && window_idle && (delay_count == '0) && !delay_mix_valid && mask_idle
      && (pair_count == '0) && mix_idle && !mix_out_cut_eof && out_mix_empty;

endmodule

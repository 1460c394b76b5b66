// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_denoise_chk
  import egb_pkg::*;
  import egb_denoise_pkg::*;
#(
    parameter int unsigned DELAY_DEPTH   = 34560,
    parameter int unsigned DELAY_COUNT_W = 16,
    parameter int unsigned SKID_DEPTH    = 2,
    parameter int unsigned SKID_COUNT_W  = 2
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  res_denoise_valid,
    input logic                                  denoise_res_ready,
    input egb_result_t                           res_denoise_result,
    input logic                                  mask_denoise_valid,
    input logic                                  denoise_mask_ready,
    input egb_mask_pix_t                         mask_denoise_pix,
    input egb_snap_t         [              1:0] eng_snap,
    input logic                                  m_axis_video_tvalid,
    input logic                                  m_axis_video_tready,
    input logic              [  AXIS_DATA_W-1:0] m_axis_video_tdata,
    input logic                                  m_axis_video_tuser,
    input logic                                  m_axis_video_tlast,
    input logic                                  denoise_idle,
    input logic                                  denoise_gate_start,
    input logic                                  window_delay_valid,
    // only the marker bits of a candidate are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input egb_denoise_cand_t                     window_delay_cand,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [      COORD_W-1:0] window_delay_x,
    input logic              [      COORD_W-1:0] window_delay_line,
    input logic                                  delay_full,
    input logic              [DELAY_COUNT_W-1:0] delay_count,
    input logic                                  mix_meet,
    input logic              [      COORD_W-1:0] mix_meet_x,
    input logic              [      COORD_W-1:0] mix_meet_line,
    input logic                                  mix_meet_marker,
    input logic                                  mix_delay_ready,
    input logic                                  delay_mix_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              [       CAND_W-1:0] delay_mix_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                  mask_pair_valid,
    input logic                                  pair_push_ready,
    input logic                                  res_valid,
    input logic                                  res_ready,
    input egb_result_t                           res_result,
    input logic              [ SKID_COUNT_W-1:0] res_count,
    input logic                                  mask_valid,
    input logic                                  mask_ready,
    input egb_mask_pix_t                         mask_pix,
    input logic              [ SKID_COUNT_W-1:0] mask_count
);

  localparam int unsigned FRAMES = 32;
  localparam int unsigned FRAME_W = $clog2(FRAMES);
  localparam int unsigned SLOTS = DELAY_DEPTH + 64;
  localparam int unsigned SLOT_W = $clog2(SLOTS);

  typedef struct packed {
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
    logic               ended;
    logic               complete;
    logic [31:0]        results;
  } frame_t;

  typedef struct packed {
    logic               marker;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
  } slot_t;

  logic res_take;
  logic mask_take;
  logic [SKID_COUNT_W-1:0] res_count_model_q;
  logic [SKID_COUNT_W-1:0] mask_count_model_q;
  logic out_take;
  logic res_enter;
  logic res_done;
  logic mask_done;

  // frames in order, entered on the results, left on the classes
  frame_t frame_q[FRAMES];
  logic [FRAME_W-1:0] frame_tail_q;
  logic [FRAME_W-1:0] mask_head_q;
  logic [FRAME_W:0] frames_ahead_q;
  // the length checks of the results read only the sizes
  /* verilator lint_off UNUSEDSIGNAL */
  frame_t res_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_t mask_frame;
  logic res_open_q;
  logic [COORD_W-1:0] res_x_q;
  logic [COORD_W-1:0] res_line_q;
  logic [31:0] res_count_q;
  logic [31:0] mask_count_q;
  logic [31:0] mask_results;
  logic mask_open_q;
  logic [COORD_W-1:0] mask_x_q;
  logic [COORD_W-1:0] mask_line_q;

  // positions of the candidates in the delay line
  slot_t slot_q[SLOTS];
  logic [SLOT_W-1:0] slot_head_q;
  logic [SLOT_W-1:0] slot_tail_q;
  logic [SLOT_W:0] slot_count_q;
  slot_t slot_head;

  // output lines
  logic out_in_line_q;

  assign res_take   = res_denoise_valid && denoise_res_ready;
  assign mask_take  = mask_denoise_valid && denoise_mask_ready;
  assign out_take   = m_axis_video_tvalid && m_axis_video_tready;
  assign res_enter  = res_take && !res_open_q;
  assign res_done   = res_take && (res_denoise_result.cut || res_denoise_result.eof);
  assign mask_done  = mask_take && (mask_denoise_pix.cut || mask_denoise_pix.eof);
  assign res_frame  = frame_q[frame_tail_q-1'b1];
  assign mask_frame = frame_q[mask_head_q];
  assign slot_head  = slot_q[slot_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_tail_q <= '0;
      mask_head_q <= '0;
      frames_ahead_q <= '0;
      res_open_q <= 1'b0;
      res_count_q <= '0;
      mask_count_q <= '0;
      res_x_q <= '0;
      res_line_q <= '0;
      mask_open_q <= 1'b0;
      mask_x_q <= '0;
      mask_line_q <= '0;
      slot_head_q <= '0;
      slot_tail_q <= '0;
      slot_count_q <= '0;
      out_in_line_q <= 1'b0;
    end else begin
      if (res_enter) begin
        frame_q[frame_tail_q] <= '{
            width: eng_snap[res_denoise_result.parity].cfg.width,
            height: eng_snap[res_denoise_result.parity].cfg.height,
            ended: 1'b0,
            complete: 1'b0,
            results: '0
        };
        frame_tail_q <= frame_tail_q + 1'b1;
      end
      if (res_done) begin
        frame_q[res_enter?frame_tail_q : frame_tail_q-1'b1].ended <= 1'b1;
        frame_q[res_enter?frame_tail_q : frame_tail_q-1'b1].complete <= !res_denoise_result.cut;
        frame_q[res_enter ? frame_tail_q : frame_tail_q-1'b1].results <=
            res_count_q + 32'(!res_denoise_result.cut);
      end
      if (res_take) begin
        res_count_q <= res_done ? '0 : res_count_q + 1'b1;
      end
      if (mask_take) begin
        mask_count_q <= mask_done ? '0 : mask_count_q + 1'b1;
      end
      if (mask_done) begin
        mask_head_q <= mask_head_q + 1'b1;
      end
      frames_ahead_q <= frames_ahead_q + (FRAME_W + 1)'(res_enter) - (FRAME_W + 1)'(mask_done);

      if (res_take) begin
        res_open_q <= !res_done;
        if (!res_denoise_result.cut) begin
          res_x_q <= res_denoise_result.eol ? '0 : res_denoise_result.x + 1'b1;
          res_line_q <= res_denoise_result.eol ? res_denoise_result.line + 1'b1
              : res_denoise_result.line;
        end
      end
      if (mask_take) begin
        mask_open_q <= !mask_done;
        if (mask_done) begin
          mask_x_q <= '0;
          mask_line_q <= '0;
        end else if (mask_denoise_pix.eol) begin
          mask_x_q <= '0;
          mask_line_q <= mask_line_q + 1'b1;
        end else begin
          mask_x_q <= mask_x_q + 1'b1;
        end
      end

      if (window_delay_valid) begin
        slot_q[slot_tail_q] <= '{
            marker: window_delay_cand.pad && window_delay_cand.elig,
            x: window_delay_x,
            line: window_delay_line
        };
        slot_tail_q <= (slot_tail_q == SLOT_W'(SLOTS - 1)) ? '0 : slot_tail_q + 1'b1;
      end
      if (mix_meet) begin
        slot_head_q <= (slot_head_q == SLOT_W'(SLOTS - 1)) ? '0 : slot_head_q + 1'b1;
      end
      slot_count_q <= slot_count_q + (SLOT_W + 1)'(window_delay_valid) - (SLOT_W + 1)'(mix_meet);

      if (out_take) begin
        out_in_line_q <= !m_axis_video_tlast;
      end
    end
  end

  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  egb_result_t res_denoise_result_prev_q;
  egb_mask_pix_t mask_denoise_pix_prev_q;
  logic [AXIS_DATA_W-1:0] m_axis_video_tdata_prev_q;
  logic m_axis_video_tuser_prev_q;
  logic m_axis_video_tlast_prev_q;

  always_ff @(posedge clk) begin
    res_denoise_result_prev_q <= res_denoise_result;
    mask_denoise_pix_prev_q   <= mask_denoise_pix;
    m_axis_video_tdata_prev_q <= m_axis_video_tdata;
    m_axis_video_tuser_prev_q <= m_axis_video_tuser;
    m_axis_video_tlast_prev_q <= m_axis_video_tlast;
  end

  // stream rules
  assert property (@(posedge clk) disable iff (!rst_n)
      res_denoise_valid && !denoise_res_ready |=> res_denoise_valid && (res_denoise_result == res_denoise_result_prev_q))
  else $error("result beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_denoise_valid && !denoise_mask_ready |=> mask_denoise_valid && (mask_denoise_pix == mask_denoise_pix_prev_q))
  else $error("class beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid && !m_axis_video_tready |=> m_axis_video_tvalid && (m_axis_video_tdata == m_axis_video_tdata_prev_q) && (m_axis_video_tuser == m_axis_video_tuser_prev_q) && (m_axis_video_tlast == m_axis_video_tlast_prev_q))
  else $error("output beat changed before it was taken");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !m_axis_video_tvalid && (res_count == '0) && (mask_count == '0))
  else $error("valid or input beat held in reset");

  // result skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_count_model_q <= '0;
    end else begin
      res_count_model_q <= res_count_model_q + SKID_COUNT_W'(res_denoise_valid && denoise_res_ready)
          - SKID_COUNT_W'(res_valid && res_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (res_count <= SKID_COUNT_W'(SKID_DEPTH)) && (res_count == res_count_model_q))
  else $error("result skid buffer overflow or count differs from beats in and out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (denoise_res_ready == (res_count != SKID_COUNT_W'(SKID_DEPTH))) && (res_valid == (res_count != '0)))
  else $error("result ready or valid not formed from the skid buffer count");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && !res_ready |=> res_valid && $stable(
      res_result
  ))
  else $error("result skid buffer head changed before it was taken");

  // class skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_count_model_q <= '0;
    end else begin
      mask_count_model_q <= mask_count_model_q + SKID_COUNT_W'(mask_denoise_valid && denoise_mask_ready)
          - SKID_COUNT_W'(mask_valid && mask_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (mask_count <= SKID_COUNT_W'(SKID_DEPTH)) && (mask_count == mask_count_model_q))
  else $error("class skid buffer overflow or count differs from beats in and out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (denoise_mask_ready == (mask_count != SKID_COUNT_W'(SKID_DEPTH))) && (mask_valid == (mask_count != '0)))
  else $error("class ready or valid not formed from the skid buffer count");

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_valid && !mask_ready |=> mask_valid && $stable(
      mask_pix
  ))
  else $error("class skid buffer head changed before it was taken");

  // input framing as the engine and the morphology issue it
  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && !res_denoise_result.cut |-> (res_denoise_result.sof == !res_open_q) &&
      (res_denoise_result.sof ||
      ((res_denoise_result.x == res_x_q) && (res_denoise_result.line == res_line_q))))
  else $error("result out of raster order");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_take && !res_denoise_result.cut && !res_denoise_result.sof |->
      (res_denoise_result.eol == (res_denoise_result.x == res_frame.width - 1'b1)) &&
      (res_denoise_result.eof == (res_denoise_result.eol &&
      (res_denoise_result.line == res_frame.height - 1'b1))))
  else $error("result line or frame length differs from the snapshot");

  // settings copied at a frame's first result or at a cut marker with none before it
  assert property (@(posedge clk) disable iff (!rst_n) denoise_gate_start == $past(res_enter))
  else $error("gate start pulse differs from the frame's first result beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      res_enter && !res_denoise_result.cut |->
      !eng_snap[res_denoise_result.parity].cfg.width[0])
  else $error("odd frame width");

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_take |-> (frames_ahead_q != '0) || res_enter)
  else $error("class beat of a frame whose results have not started");

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_take && !mask_denoise_pix.cut |->
      (mask_denoise_pix.sof == !mask_open_q) && (mask_denoise_pix.x == mask_x_q) &&
      (mask_denoise_pix.line == mask_line_q) &&
      (mask_denoise_pix.eol == (mask_denoise_pix.x == mask_frame.width - 1'b1)) &&
      (mask_denoise_pix.eof == (mask_denoise_pix.eol &&
      (mask_denoise_pix.line == mask_frame.height - 1'b1))) &&
      (mask_denoise_pix.cls != 2'd3))
  else $error("class out of raster order, or with a wrong length or code");

  // a class only follows the results that it depends on
  assign mask_results = mask_frame.ended ? mask_frame.results
      : (((frames_ahead_q == 1) && res_open_q) ? res_count_q : mask_frame.results);

  assert property (@(posedge clk) disable iff (!rst_n)
      mask_take && (frames_ahead_q != '0) && !(mask_frame.ended && mask_frame.complete) |->
      (mask_count_q + 32'(mask_frame.width) + 32'd1 < mask_results + 32'(mask_denoise_pix.cut))
      || (mask_denoise_pix.cut && (mask_count_q == '0)))
  else $error("class ahead of the results it depends on");

  assert property (@(posedge clk) disable iff (!rst_n) frames_ahead_q <= (FRAME_W + 1)'(FRAMES - 1))
  else $error("checker frame queue overflow");

  // delay line and its pointers
  assert property (@(posedge clk) disable iff (!rst_n) window_delay_valid |-> !delay_full)
  else $error("candidate pushed into a full delay line");

  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(delay_count) == 32'(slot_count_q)) && (32'(delay_count) <= DELAY_DEPTH))
  else $error("delay line count differs from the candidates pushed and taken");

  assert property (@(posedge clk) disable iff (!rst_n) mix_delay_ready |-> delay_mix_valid)
  else $error("candidate taken from an empty delay line");

  // alignment, the pair and its candidates agree on x and line
  assert property (@(posedge clk) disable iff (!rst_n)
      mix_meet && !mix_meet_marker |-> !slot_head.marker && (slot_head.x == mix_meet_x) &&
      (slot_head.line == mix_meet_line))
  else $error("a pair met candidates of another position, or the end marker of a cut frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      mix_meet |-> (slot_count_q != '0) &&
      ((delay_mix_data[CAND_W-1] && delay_mix_data[CAND_W-2]) == slot_head.marker))
  else $error("candidate taken does not match the one pushed");

  // pair queue
  assert property (@(posedge clk) disable iff (!rst_n) mask_pair_valid |-> pair_push_ready)
  else $error("pair queue overflow");

  // output lines, once started, at one pixel per clock
  assert property (@(posedge clk) disable iff (!rst_n) out_in_line_q |-> m_axis_video_tvalid)
  else $error("output line paused after its first beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && m_axis_video_tuser |-> !out_in_line_q)
  else $error("start of frame in the middle of a line");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_video_tvalid |-> (m_axis_video_tdata[AXIS_DATA_W-1:2*PIX_W] == '0))
  else $error("output bits 23:20 set");

  // idle means empty from the inputs to the port
  assert property (@(posedge clk) disable iff (!rst_n)
      denoise_idle |-> !m_axis_video_tvalid && !res_open_q && !mask_open_q &&
      (frames_ahead_q == '0) && (slot_count_q == '0) && !out_in_line_q)
  else $error("idle while a frame is held");

endmodule

bind egb_denoise egb_denoise_chk #(
    .DELAY_DEPTH  (DELAY_DEPTH),
    .DELAY_COUNT_W(DELAY_COUNT_W),
    .SKID_DEPTH   (SKID_DEPTH),
    .SKID_COUNT_W (SKID_COUNT_W)
) u_denoise_chk (.*);

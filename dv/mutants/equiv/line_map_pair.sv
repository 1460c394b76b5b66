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
    input logic                             eng_fc_sof,
    input logic                             eng_fc_skid_empty,
    input logic                             out_fc_eof,
    input logic                             stats_gate_start,
    input logic                             denoise_gate_start,
    input logic           [    COORD_W-1:0] line_choice
);

  logic rst_n;
  logic started_q = 1'b0;
  logic fc_eng_valid;
  logic mutant_init;
  logic [2:0] mutant_next_init;
  logic invalidated_q;
  logic [COORD_W-1:0] line_q;
  logic line_in_map;

  // reset in the first cycle, and again whenever requested
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_request;

  egb_frame_ctrl u_design (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axis_video_tvalid  (s_axis_video_tvalid),
      .s_axis_video_tready  (),
      .s_axis_video_tdata   (s_axis_video_tdata),
      .s_axis_video_tuser   (s_axis_video_tuser),
      .s_axis_video_tlast   (s_axis_video_tlast),
      .hdr_fc_merged        (1'b0),
      .hdr_fc_sof_held      (1'b0),
      .fc_regs_commit       (),
      .regs_cfg             (regs_cfg),
      .fc_snap              (),
      .fc_eng_valid         (fc_eng_valid),
      .fc_eng_ready         (fc_eng_ready),
      .fc_eng_pix           (),
      .fc_eng_map_init      (),
      .fc_eng_map_valid     (),
      .fc_eng_map_invalidate(),
      .fc_eng_map_line      (),
      .fc_eng_map_line_init (),
      .eng_fc_skid_empty    (eng_fc_skid_empty),
      .fc_fetch_start       (),
      .fc_fetch_snap        (),
      .fc_fetch_prev_cut    (),
      .fetch_fc_idle        (fetch_fc_idle),
      .wb_fc_line_valid     (wb_fc_line_valid),
      .wb_fc_line           (wb_fc_line),
      .wb_fc_closed         (wb_fc_closed),
      .fc_out_valid         (),
      .fc_out_ready         (fc_out_ready),
      .fc_out_pix           (),
      .out_fc_idle          (out_fc_idle),
      .eng_fc_idle          (eng_fc_idle),
      .eng_fc_sof           (eng_fc_sof),
      .out_fc_eof           (out_fc_eof),
      .stats_gate_start     (stats_gate_start),
      .denoise_gate_start   (denoise_gate_start),
      .fc_regs_overflow     (),
      .fc_regs_short_line   (),
      .fc_regs_long_line    (),
      .fc_regs_extra_line   (),
      .fc_regs_cut_frame    (),
      .fc_regs_frame_start  (),
      .fc_regs_frame_done   ()
  );

  // the faulty map sees exactly the inputs of the design's own map
  egb_line_map_mutant #(
      .LOOKUPS(3)
  ) u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .invalidate      (u_design.u_line_map.invalidate),
      .invalidate_seq  (u_design.u_line_map.invalidate_seq),
      .frame_seq       (u_design.u_line_map.frame_seq),
      .wb_fc_line_valid(wb_fc_line_valid),
      .wb_fc_line      (wb_fc_line),
      .lookup_line     (u_design.u_line_map.lookup_line),
      .lookup_init     (mutant_init),
      .lookup_next_line(u_design.u_line_map.lookup_next_line),
      .lookup_next_init(mutant_next_init)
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

  // output queue occupancy, the depth being the controller's PIPE_DEPTH
  localparam int unsigned QUEUE_DEPTH = 56;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic [QUEUE_PTR_W-1:0] queue_rd_ptr;
  logic [QUEUE_PTR_W-1:0] queue_wr_ptr;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [QUEUE_PTR_W:0] queue_fill;
  logic [QUEUE_DEPTH-1:0] queue_slot_full;
  logic [QUEUE_DEPTH-1:0] queue_slot_bypass;
  logic frame_running;

  // the controller's state codes
  localparam logic [3:0] STATE_LINE = 4'd1;
  localparam logic [3:0] STATE_PAD = 4'd2;
  localparam logic [3:0] STATE_SKIP = 4'd3;
  localparam logic [3:0] STATE_CUT = 4'd5;
  localparam logic [3:0] STATE_START = 4'd9;

  assign queue_rd_ptr = u_design.u_out_queue.rd_ptr_q;
  assign queue_wr_ptr = u_design.u_out_queue.wr_ptr_q;
  assign queue_count = u_design.u_out_queue.count_q;
  assign queue_fill = (queue_wr_ptr >= queue_rd_ptr) ?
      (QUEUE_PTR_W + 1)'(queue_wr_ptr - queue_rd_ptr) :
      (QUEUE_PTR_W + 1)'(queue_wr_ptr) + (QUEUE_PTR_W + 1)'(QUEUE_DEPTH) -
      (QUEUE_PTR_W + 1)'(queue_rd_ptr);

  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (slot >= queue_rd_ptr) begin
        queue_slot_full[slot] = (slot - queue_rd_ptr) < queue_count;
      end else begin
        queue_slot_full[slot] = (slot + QUEUE_DEPTH - queue_rd_ptr) < queue_count;
      end
      queue_slot_bypass[slot] = u_design.u_out_queue.mem_q[slot][$bits(egb_pix_t)];
    end
  end

  assign frame_running = (4'(u_design.state_q) == STATE_LINE) ||
      (4'(u_design.state_q) == STATE_PAD) || (4'(u_design.state_q) == STATE_CUT) ||
      (4'(u_design.state_q) == STATE_SKIP);

  always_comb begin
    if (rst_n) begin
      engine_after_invalidate : assert (!fc_eng_valid || invalidated_q);

      // strengthening for the engine induction, up to the first invalidation
      // every frame started is a bypass frame, and so is every beat in flight
      bypass_out_register : assert (invalidated_q || !u_design.eng_valid_q);
      bypass_model_unseen : assert (invalidated_q || !u_design.model_seen_q);
      bypass_start_snap :
      assert (invalidated_q || (4'(u_design.state_q) != STATE_START) ||
          u_design.snap_next.cfg.bypass || u_design.snap_next.invalidate);
      bypass_frame : assert (invalidated_q || !frame_running || u_design.bypass_q);
      bypass_stage_a :
      assert (invalidated_q || !u_design.stage_a_valid_q || u_design.stage_a_q.bypass);
      bypass_stage_b :
      assert (invalidated_q || !u_design.stage_b_valid_q || u_design.stage_b_q.bypass);
      bypass_stage_c :
      assert (invalidated_q || !u_design.stage_c_valid_q || u_design.stage_c_q.bypass);
      queue_pointers :
      assert ((queue_rd_ptr < QUEUE_PTR_W'(QUEUE_DEPTH)) &&
          (queue_wr_ptr < QUEUE_PTR_W'(QUEUE_DEPTH)) &&
          (queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH)) &&
          ((queue_fill == (QUEUE_PTR_W + 1)'(queue_count)) ||
          ((queue_fill == '0) && (queue_count == QUEUE_COUNT_W'(QUEUE_DEPTH)))));
      bypass_queue_slots : assert (invalidated_q || ((queue_slot_full & ~queue_slot_bypass) == '0));

      init_equal :
      assert (!invalidated_q || (u_design.u_line_map.lookup_line != line_q) ||
          (mutant_init == u_design.u_line_map.lookup_init));

      // the registered answers, equal from the invalidation on
      next_equal :
      assert (!(invalidated_q || u_design.u_line_map.invalidate) ||
          (((u_design.u_line_map.lookup_next_line[0] != line_q) ||
          (mutant_next_init[0] == u_design.u_line_map.lookup_next_init[0])) &&
          ((u_design.u_line_map.lookup_next_line[1] != line_q) ||
          (mutant_next_init[1] == u_design.u_line_map.lookup_next_init[1])) &&
          ((u_design.u_line_map.lookup_next_line[2] != line_q) ||
          (mutant_next_init[2] == u_design.u_line_map.lookup_next_init[2]))));

      // strengthening for the induction
      bits_equal :
      assert (!invalidated_q || !line_in_map ||
          (u_mutant.map_q[line_q] == u_design.u_line_map.map_q[line_q]));
      guards_equal :
      assert (!invalidated_q ||
          (u_mutant.guard_q == u_design.u_line_map.guard_q) &&
          (u_mutant.guard_seq_q == u_design.u_line_map.guard_seq_q));
    end
  end

endmodule

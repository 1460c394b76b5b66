module egb_frame_ctrl
  import egb_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             s_axis_video_tvalid,
    output logic                             s_axis_video_tready,
    // bits 23:20 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [AXIS_DATA_W-1:0] s_axis_video_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             s_axis_video_tuser,
    input  logic                             s_axis_video_tlast,
    input  logic                             hdr_fc_merged,
    input  logic                             hdr_fc_sof_held,
    output logic                             fc_regs_commit,
    input  egb_cfg_t                         regs_cfg,
    output egb_snap_t      [            1:0] fc_snap,
    output logic                             fc_eng_valid,
    input  logic                             fc_eng_ready,
    output egb_pix_t                         fc_eng_pix,
    output logic                             fc_eng_map_init,
    output logic                             fc_eng_map_valid,
    output logic                             fc_eng_map_invalidate,
    output logic           [    COORD_W-1:0] fc_eng_map_line,
    output logic                             fc_eng_map_line_init,
    input  logic                             eng_fc_skid_empty,
    output logic                             fc_fetch_start,
    output egb_snap_t                        fc_fetch_snap,
    output logic                             fc_fetch_prev_cut,
    input  logic                             fetch_fc_idle,
    input  logic                             wb_fc_line_valid,
    input  egb_line_done_t                   wb_fc_line,
    input  logic                             wb_fc_closed,
    output logic                             fc_out_valid,
    input  logic                             fc_out_ready,
    output egb_pix_t                         fc_out_pix,
    input  logic                             out_fc_idle,
    input  logic                             eng_fc_idle,
    input  logic                             eng_fc_sof,
    input  logic                             out_fc_eof,
    input  logic                             stats_gate_start,
    input  logic                             denoise_gate_start,
    output logic                             fc_regs_overflow,
    output logic                             fc_regs_short_line,
    output logic                             fc_regs_long_line,
    output logic                             fc_regs_extra_line,
    output logic                             fc_regs_cut_frame,
    output logic                             fc_regs_frame_start,
    output logic                             fc_regs_frame_done
);

  localparam int unsigned FIFO_DEPTH = 4096;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  // The queue lets the controller run this many beats ahead of the engine, so a
  // start of frame is committed, and its first read issued, that much earlier.
  // 56 beats is the deepest queue that stays below the size that needs a RAM.
  localparam int unsigned PIPE_DEPTH = 56;
  localparam int unsigned PIPE_COUNT_W = $clog2(PIPE_DEPTH + 1);
  localparam int unsigned FRAMES = 4;
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAMES + 1);
  localparam int unsigned MAP_LOOKUPS = 3;
  localparam int unsigned MAP_HEAD = 0;
  localparam int unsigned MAP_HELD = 1;
  localparam int unsigned MAP_REPORT = 2;

  typedef struct packed {
    logic             merged;
    logic             tuser;
    logic             tlast;
    logic [PIX_W-1:0] chroma;
    logic [PIX_W-1:0] luma;
  } in_beat_t;

  typedef struct packed {
    logic     bypass;
    egb_pix_t pix;
  } pipe_beat_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LINE,
    ST_PAD,
    ST_SKIP,
    ST_DONE,
    ST_CUT,
    ST_GATE,
    ST_COMMIT,
    ST_SNAP,
    ST_START
  } state_e;

  // input fifo
  in_beat_t fifo_push_beat;
  in_beat_t fifo_head;
  logic fifo_push_valid;
  logic fifo_full;
  logic fifo_head_valid;
  logic fifo_pop;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic held_cut;

  // frame state
  state_e state_q;
  state_e state_d;
  logic [COORD_W-1:0] x_q;
  logic [COORD_W-1:0] y_q;
  logic [COORD_W-1:0] x_last_q;
  logic [COORD_W-1:0] y_last_q;
  logic [COORD_W-1:0] width_q;
  logic parity_q;
  logic bypass_q;
  logic frame_open_q;
  logic frame_cut_q;
  logic sof_next_q;
  logic extra_seen_q;
  logic [FRAME_SEQ_W-1:0] seq_q;
  logic model_seen_q;
  logic at_x_last;
  logic at_y_last;

  // snapshots
  egb_snap_t [1:0] snap_q;
  egb_snap_t snap_new;
  logic snap_write;
  // the controller reads a few fields of the next frame's snapshot
  /* verilator lint_off UNUSEDSIGNAL */
  egb_snap_t snap_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [COORD_W-1:0] model_width_q;
  logic [COORD_W-1:0] model_height_q;
  logic [MODEL_ADDR_W-1:0] model_base_q;
  logic model_color_q;
  logic model_merged_q;
  logic geometry_differs;
  logic color_differs;
  logic merged_differs;

  // start of frame
  logic start_fire;
  logic start_ready;
  logic start_drain;
  logic drain_idle;
  logic drain_idle_q;
  logic gate_open;
  logic sof_waiting_q;
  logic fetch_start_q;
  logic fetch_prev_cut_q;
  logic fetch_parity_q;
  logic fetch_snap_write;
  egb_snap_t fetch_snap_q;

  // zones
  logic [ZONES-1:0] pending_q;
  logic [ZONES-1:0] pending_merged;
  logic [1:0][ZONES-1:0] pending_frame_q;
  logic [ZONES-1:0][COORD_W-1:0] pass_line_q;
  logic [ZONES-1:0] pass_enable_q;
  logic [ZONES-1:0] pass_now;
  logic eol_emit;

  // pipeline
  logic emit;
  logic emit_ok;
  pipe_beat_t emit_beat;
  logic [PIPE_COUNT_W-1:0] inflight_q;
  logic stage_a_valid_q;
  logic stage_b_valid_q;
  logic stage_c_valid_q;
  pipe_beat_t stage_a_q;
  pipe_beat_t stage_b_q;
  pipe_beat_t stage_c_q;
  logic [ZONES-1:0] zone_hit_c;
  logic freeze_c;
  logic zone_init_c;
  pipe_beat_t out_push_beat;
  pipe_beat_t out_head;
  logic out_head_valid;
  logic out_head_ready;
  logic out_pop;
  // only the bound checker reads them
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  logic map_init;
  /* verilator lint_on UNUSEDSIGNAL */

  // output register
  logic eng_valid_q;
  logic bypass_valid_q;
  egb_pix_t out_pix_q;
  logic eng_map_init_q;
  logic eng_map_init_d;
  logic map_invalidate;
  logic map_valid_q;
  logic map_invalidate_q;
  logic [COORD_W-1:0] map_line_q;
  logic map_line_init_q;
  logic out_take;
  logic out_empty;
  logic pipe_empty;
  logic [MAP_LOOKUPS-1:0][COORD_W-1:0] map_line_next;
  logic [MAP_LOOKUPS-1:0] map_init_next;
  logic head_init_next;
  logic held_init_next;
  logic eng_sof;
  logic gate_fc_ready;

  // events
  logic overflow_d;
  logic short_line_d;
  logic long_line_d;
  logic extra_line_d;
  logic cut_frame_d;

  // frame done
  logic frames_push_ready;
  logic frames_head_valid;
  logic frames_head_bypass;
  logic frame_done;
  logic [FRAME_COUNT_W-1:0] out_eof_count_q;
  logic [FRAME_COUNT_W-1:0] wb_closed_count_q;

  // input side
  assign s_axis_video_tready = rst_n;
  assign fifo_push_valid = s_axis_video_tvalid && s_axis_video_tready;
  assign fifo_push_beat = '{
          merged: hdr_fc_merged,
          tuser: s_axis_video_tuser,
          tlast: s_axis_video_tlast,
          chroma: s_axis_video_tdata[2*PIX_W-1:PIX_W],
          luma: s_axis_video_tdata[PIX_W-1:0]
      };
  assign overflow_d = fifo_push_valid && fifo_full;

  egb_input_fifo #(
      .ENTRY_W($bits(in_beat_t)),
      .DEPTH  (FIFO_DEPTH)
  ) u_input_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo_push_valid),
      .push_data (fifo_push_beat),
      .push_full (fifo_full),
      .pop_valid (fifo_head_valid),
      .pop_ready (fifo_pop),
      .pop_data  (fifo_head),
      .count     (fifo_count)
  );

  // frame sequencer
  assign at_x_last = (x_q == x_last_q);
  assign at_y_last = (y_q == y_last_q);
  assign emit_ok   = (inflight_q < PIPE_COUNT_W'(PIPE_DEPTH));
  assign gate_open = !sof_waiting_q && frames_push_ready;
  // the count covers the words still on their way to the head
  assign held_cut = hdr_fc_sof_held && (fifo_count == '0) && !fifo_push_valid && frame_open_q;

  always_comb begin
    state_d = state_q;
    fifo_pop = 1'b0;
    emit = 1'b0;
    emit_beat = '0;
    emit_beat.bypass = bypass_q;
    emit_beat.pix.parity = parity_q;
    emit_beat.pix.x = x_q;
    emit_beat.pix.line = y_q;
    emit_beat.pix.luma = fifo_head.luma;
    emit_beat.pix.chroma = fifo_head.chroma;
    short_line_d = 1'b0;
    long_line_d = 1'b0;
    extra_line_d = 1'b0;
    cut_frame_d = 1'b0;
    start_fire = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        if (fifo_head_valid) begin
          if (fifo_head.tuser) begin
            state_d = ST_GATE;
          end else begin
            fifo_pop = 1'b1;
          end
        end
      end

      ST_DONE: begin
        if (fifo_head_valid) begin
          if (fifo_head.tuser) begin
            state_d = ST_GATE;
          end else begin
            fifo_pop = 1'b1;
            extra_line_d = !extra_seen_q;
          end
        end
      end

      ST_SKIP: begin
        if (fifo_head_valid) begin
          if (fifo_head.tuser) begin
            state_d = frame_open_q ? ST_CUT : ST_GATE;
          end else begin
            fifo_pop = 1'b1;
            if (fifo_head.tlast) begin
              state_d = frame_open_q ? ST_LINE : ST_DONE;
            end
          end
        end else if (held_cut) begin
          state_d = ST_CUT;
        end
      end

      ST_LINE: begin
        if (fifo_head_valid) begin
          if (fifo_head.tuser && !sof_next_q) begin
            state_d = ST_CUT;
          end else if (emit_ok) begin
            fifo_pop = 1'b1;
            emit = 1'b1;
            emit_beat.pix.sof = sof_next_q;
            if (at_x_last) begin
              emit_beat.pix.eol = 1'b1;
              emit_beat.pix.eof = at_y_last;
              long_line_d = !fifo_head.tlast;
              if (!fifo_head.tlast) begin
                state_d = ST_SKIP;
              end else if (at_y_last) begin
                state_d = ST_DONE;
              end
            end else if (fifo_head.tlast) begin
              short_line_d = 1'b1;
              state_d = ST_PAD;
            end
          end
        end else if (held_cut) begin
          state_d = ST_CUT;
        end
      end

      ST_PAD: begin
        if (emit_ok) begin
          emit = 1'b1;
          emit_beat.pix.pad = 1'b1;
          emit_beat.pix.luma = VOID_LUMA;
          emit_beat.pix.chroma = VOID_CHROMA;
          if (at_x_last) begin
            emit_beat.pix.eol = 1'b1;
            emit_beat.pix.eof = at_y_last;
            state_d = at_y_last ? ST_DONE : ST_LINE;
          end
        end
      end

      // a cut marker carries the frame width, as the engine's does
      ST_CUT: begin
        if (emit_ok) begin
          emit = 1'b1;
          emit_beat.pix.cut = 1'b1;
          emit_beat.pix.x = width_q;
          emit_beat.pix.luma = VOID_LUMA;
          emit_beat.pix.chroma = VOID_CHROMA;
          cut_frame_d = 1'b1;
          // A cut on a start of frame held in the merge waits for its beat as after a
          // complete frame, so that the beat does not cut a second time when it arrives.
          state_d = fifo_head_valid ? ST_GATE : ST_DONE;
        end
      end

      ST_GATE: begin
        if (gate_open) begin
          state_d = ST_COMMIT;
        end
      end

      ST_COMMIT: begin
        state_d = ST_SNAP;
      end

      ST_SNAP: begin
        state_d = ST_START;
      end

      ST_START: begin
        if (start_ready) begin
          start_fire = 1'b1;
          state_d = ST_LINE;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  assign eol_emit = emit && emit_beat.pix.eol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_q <= '0;
      y_q <= '0;
    end else if (start_fire) begin
      x_q <= '0;
      y_q <= '0;
    end else if (emit && !emit_beat.pix.cut) begin
      if (at_x_last) begin
        x_q <= '0;
        y_q <= y_q + 1'b1;
      end else begin
        x_q <= x_q + 1'b1;
      end
    end
  end

  // frame flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_cut_q  <= 1'b0;
      sof_next_q   <= 1'b0;
      extra_seen_q <= 1'b0;
    end else begin
      if (start_fire) begin
        frame_open_q <= 1'b1;
      end else if ((eol_emit && emit_beat.pix.eof) || cut_frame_d) begin
        frame_open_q <= 1'b0;
      end

      if (start_fire || cut_frame_d) begin
        frame_cut_q <= cut_frame_d;
      end

      if (start_fire || emit) begin
        sof_next_q <= start_fire;
      end

      if (start_fire || extra_line_d) begin
        extra_seen_q <= extra_line_d;
      end
    end
  end

  // snapshot of the committed configuration
  assign geometry_differs = (regs_cfg.width != model_width_q) ||
      (regs_cfg.height != model_height_q) || (regs_cfg.model_base != model_base_q);
  assign color_differs = (regs_cfg.color != model_color_q);
  // the start of frame waits at the fifo head from the commit to the start
  assign merged_differs = (fifo_head.merged != model_merged_q);

  always_comb begin
    snap_new = '0;
    snap_new.cfg = regs_cfg;
    snap_new.seq = seq_q;
    if (!regs_cfg.bypass) begin
      snap_new.geom_change = !model_seen_q || bypass_q || geometry_differs;
      snap_new.invalidate = !model_seen_q || bypass_q || geometry_differs || color_differs ||
          merged_differs || regs_cfg.model_reset;
    end
  end

  assign snap_write = (state_q == ST_SNAP);

  always_ff @(posedge clk) begin
    if (snap_write) begin
      snap_q[seq_q[0]] <= snap_new;
    end
  end

  assign fc_snap = snap_q;
  assign snap_next = snap_q[seq_q[0]];

  // frame start
  assign start_drain = snap_next.cfg.bypass || bypass_q;
  // a bypass run also waits for every earlier frame to be done, so that no write is
  // outstanding when the fetch reads the first model frame after it unfenced
  assign drain_idle = pipe_empty && eng_fc_idle && out_fc_idle && fetch_fc_idle &&
      !frames_head_valid;
  // An invalidating start also waits for the engine's pixel skid to drain, so that every
  // pixel of the previous frame is issued with the map as it stood before the invalidation.
  assign start_ready = (!(start_drain || snap_next.invalidate) || pipe_empty) &&
      (!snap_next.invalidate || eng_fc_skid_empty) &&
      (!start_drain || (drain_idle && drain_idle_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_idle_q <= 1'b0;
    end else begin
      drain_idle_q <= drain_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
      parity_q <= 1'b0;
      bypass_q <= 1'b0;
      width_q <= COORD_W'(MAX_WIDTH);
      x_last_q <= COORD_W'(MAX_WIDTH - 1);
      y_last_q <= COORD_W'(MAX_HEIGHT - 1);
      model_seen_q <= 1'b0;
      model_width_q <= '0;
      model_height_q <= '0;
      model_base_q <= '0;
      model_color_q <= 1'b0;
      model_merged_q <= 1'b0;
    end else if (start_fire) begin
      seq_q <= seq_q + 1'b1;
      parity_q <= seq_q[0];
      bypass_q <= snap_next.cfg.bypass;
      width_q <= snap_next.cfg.width;
      x_last_q <= snap_next.cfg.width - 1'b1;
      y_last_q <= snap_next.cfg.height - 1'b1;
      if (!snap_next.cfg.bypass) begin
        model_seen_q   <= 1'b1;
        model_width_q  <= snap_next.cfg.width;
        model_height_q <= snap_next.cfg.height;
        model_base_q   <= snap_next.cfg.model_base;
        model_color_q  <= snap_next.cfg.color;
        model_merged_q <= fifo_head.merged;
      end
    end
  end

  // The fetch gets a copy of the slot that the parity selects, so that its port leaves a flop.
  // The copy loads at every start and at every write of that slot, which only the first
  // snapshot after reset makes.
  assign fetch_snap_write = snap_write && (seq_q[0] == fetch_parity_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_start_q <= 1'b0;
      fetch_prev_cut_q <= 1'b0;
      fetch_parity_q <= 1'b0;
      fetch_snap_q <= '0;
    end else begin
      fetch_start_q <= start_fire && !snap_next.cfg.bypass;
      if (start_fire) begin
        fetch_prev_cut_q <= frame_cut_q && !bypass_q;
        fetch_parity_q   <= seq_q[0];
      end
      if (start_fire || fetch_snap_write) begin
        fetch_snap_q <= start_fire ? snap_next : snap_new;
      end
    end
  end

  assign fc_fetch_start = fetch_start_q;
  assign fc_fetch_snap = fetch_snap_q;
  assign fc_fetch_prev_cut = fetch_prev_cut_q;
  assign fc_regs_commit = (state_q == ST_COMMIT);

  // pending zone resets
  assign pending_merged = pending_q | snap_next.cfg.zone_reset;

  always_comb begin
    for (int index = 0; index < ZONES; index++) begin
      pass_now[index] = pass_enable_q[index] && (pass_line_q[index] == y_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      pending_frame_q <= '0;
      pass_enable_q <= '0;
      pass_line_q <= '0;
    end else if (start_fire) begin
      pending_q <= pending_merged;
      if (snap_next.cfg.bypass) begin
        pass_enable_q <= '0;
      end else begin
        pending_frame_q[seq_q[0]] <= pending_merged;
        for (int index = 0; index < ZONES; index++) begin
          pass_enable_q[index] <= snap_next.cfg.zone[index].enable;
          pass_line_q[index] <= (snap_next.cfg.zone[index].y1 < snap_next.cfg.height) ?
              snap_next.cfg.zone[index].y1 : snap_next.cfg.height - 1'b1;
        end
      end
    end else if (eol_emit) begin
      pending_q <= pending_q & ~pass_now;
    end
  end

  // pipeline occupancy, also the room left in the output queue
  assign pipe_empty = (inflight_q == '0) && out_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else if (emit != out_pop) begin
      inflight_q <= emit ? inflight_q + 1'b1 : inflight_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sof_waiting_q <= 1'b0;
    end else if (emit && emit_beat.pix.sof) begin
      sof_waiting_q <= 1'b1;
    end else if (eng_fc_sof || (bypass_valid_q && fc_out_ready && out_pix_q.sof)) begin
      sof_waiting_q <= 1'b0;
    end
  end

  // zone lookup pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_a_valid_q <= 1'b0;
      stage_b_valid_q <= 1'b0;
      stage_c_valid_q <= 1'b0;
    end else begin
      stage_a_valid_q <= emit;
      stage_b_valid_q <= stage_a_valid_q;
      stage_c_valid_q <= stage_b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      stage_a_q <= emit_beat;
    end
    if (stage_a_valid_q) begin
      stage_b_q <= stage_a_q;
    end
    if (stage_b_valid_q) begin
      stage_c_q <= stage_b_q;
    end
  end

  egb_zone_lookup u_zone_lookup (
      .clk        (clk),
      .zone       (snap_q[stage_a_q.pix.parity].cfg.zone),
      .pending    (pending_frame_q[stage_a_q.pix.parity]),
      .x          (stage_a_q.pix.x),
      .y          (stage_a_q.pix.line),
      .zone_hit_s2(zone_hit_c),
      .freeze_s2  (freeze_c),
      .init_s2    (zone_init_c)
  );

  always_comb begin
    out_push_beat = stage_c_q;
    if (!stage_c_q.pix.cut) begin
      out_push_beat.pix.zone_hit = zone_hit_c;
      out_push_beat.pix.freeze = freeze_c;
      out_push_beat.pix.init = zone_init_c;
    end
  end

  egb_fifo #(
      .WIDTH($bits(pipe_beat_t)),
      .DEPTH(PIPE_DEPTH)
  ) u_out_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_c_valid_q),
      .push_ready(out_push_ready),
      .push_data (out_push_beat),
      .pop_valid (out_head_valid),
      .pop_ready (out_head_ready),
      .pop_data  (out_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // output register, loaded from the queue head
  assign out_empty = !eng_valid_q && !bypass_valid_q;
  assign out_take = (eng_valid_q && gate_fc_ready) || (bypass_valid_q && fc_out_ready);
  assign out_head_ready = out_empty || out_take;
  assign out_pop = out_head_valid && out_head_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_q <= 1'b0;
      bypass_valid_q <= 1'b0;
    end else if (out_pop || out_take) begin
      eng_valid_q <= out_pop && !out_head.bypass;
      bypass_valid_q <= out_pop && out_head.bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      out_pix_q <= out_head.pix;
    end
  end

  // The map bit is registered with this clock's line report applied, and is refreshed
  // while the beat waits, so the engine sees the map as it stands when the beat leaves.
  // Both lines are looked up, so that a ready only picks the answer.
  assign map_line_next[MAP_HEAD] = out_head.pix.line;
  assign map_line_next[MAP_HELD] = out_pix_q.line;
  assign map_line_next[MAP_REPORT] = wb_fc_line.line;
  assign head_init_next = !out_head.pix.cut && map_init_next[MAP_HEAD];
  assign held_init_next = !out_pix_q.cut && map_init_next[MAP_HELD];
  assign eng_map_init_d = out_pop ? head_init_next : held_init_next;
  assign map_invalidate = start_fire && snap_next.invalidate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_map_init_q <= 1'b0;
    end else begin
      eng_map_init_q <= eng_map_init_d;
    end
  end

  // map changes toward the engine's skid, in the clock after the map takes them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_q <= 1'b0;
      map_invalidate_q <= 1'b0;
    end else begin
      map_valid_q <= wb_fc_line_valid;
      map_invalidate_q <= map_invalidate;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_fc_line_valid) begin
      map_line_q <= wb_fc_line.line;
      map_line_init_q <= map_init_next[MAP_REPORT];
    end
  end

  egb_line_map #(
      .LOOKUPS(MAP_LOOKUPS)
  ) u_line_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .invalidate      (map_invalidate),
      .invalidate_seq  (seq_q),
      .frame_seq       (seq_q),
      .wb_fc_line_valid(wb_fc_line_valid),
      .wb_fc_line      (wb_fc_line),
      .lookup_line     (out_pix_q.line),
      .lookup_init     (map_init),
      .lookup_next_line(map_line_next),
      .lookup_next_init(map_init_next)
  );

  // snapshot hold toward the engine
  assign eng_sof = out_pix_q.sof && !out_pix_q.cut;

  egb_stats_gate u_stats_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .fc_gate_valid     (eng_valid_q),
      .gate_fc_ready     (gate_fc_ready),
      .fc_gate_sof       (eng_sof),
      .gate_eng_valid    (fc_eng_valid),
      .eng_gate_ready    (fc_eng_ready),
      .stats_gate_start  (stats_gate_start),
      .denoise_gate_start(denoise_gate_start)
  );

  assign fc_eng_pix = out_pix_q;
  assign fc_eng_map_init = eng_map_init_q;
  assign fc_eng_map_valid = map_valid_q;
  assign fc_eng_map_invalidate = map_invalidate_q;
  assign fc_eng_map_line = map_line_q;
  assign fc_eng_map_line_init = map_line_init_q;

  assign fc_out_valid = bypass_valid_q;
  assign fc_out_pix = out_pix_q;

  // frame done
  egb_fifo #(
      .WIDTH(1),
      .DEPTH(FRAMES)
  ) u_frames (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(start_fire),
      .push_ready(frames_push_ready),
      .push_data (snap_next.cfg.bypass),
      .pop_valid (frames_head_valid),
      .pop_ready (frame_done),
      .pop_data  (frames_head_bypass),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign frame_done = frames_head_valid && (out_eof_count_q != '0) &&
      (frames_head_bypass || (wb_closed_count_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_eof_count_q   <= '0;
      wb_closed_count_q <= '0;
    end else begin
      if (out_fc_eof != frame_done) begin
        out_eof_count_q <= out_fc_eof ? out_eof_count_q + 1'b1 : out_eof_count_q - 1'b1;
      end
      if (wb_fc_closed != (frame_done && !frames_head_bypass)) begin
        wb_closed_count_q <= wb_fc_closed ? wb_closed_count_q + 1'b1 : wb_closed_count_q - 1'b1;
      end
    end
  end

  // event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_regs_overflow <= 1'b0;
      fc_regs_short_line <= 1'b0;
      fc_regs_long_line <= 1'b0;
      fc_regs_extra_line <= 1'b0;
      fc_regs_cut_frame <= 1'b0;
      fc_regs_frame_start <= 1'b0;
      fc_regs_frame_done <= 1'b0;
    end else begin
      fc_regs_overflow <= overflow_d;
      fc_regs_short_line <= short_line_d;
      fc_regs_long_line <= long_line_d;
      fc_regs_extra_line <= extra_line_d;
      fc_regs_cut_frame <= cut_frame_d;
      fc_regs_frame_start <= fc_regs_commit;
      fc_regs_frame_done <= frame_done;
    end
  end

endmodule

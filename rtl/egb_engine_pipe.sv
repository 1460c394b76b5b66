module egb_engine_pipe
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  egb_engine_const_t [          1:0] frame_const,
    input  logic                              top_pipe_valid_s0,
    input  egb_engine_beat_t                  top_pipe_beat_s0,
    input  egb_engine_pair_t                  top_pipe_pair_s0,
    input  egb_pix_model_t                    top_pipe_model_s0,
    input  logic              [   GAIN_W-1:0] top_pipe_gain_s0,
    output logic              [MATCH_STAGE:1] pipe_top_valid_head,
    output logic                              pipe_top_trk_valid,
    output logic                              pipe_top_valid_last,
    output logic                              pipe_top_parity_last,
    output logic                              eng_out_valid,
    output egb_result_t                       eng_out_result,
    output egb_track_sample_t                 eng_trk_sample,
    output logic                              eng_wb_valid,
    output egb_wb_rec_t                       eng_wb_rec
);

  localparam logic [CONF_W-1:0] CONF_FULL = '1;

  // fields that ride behind the match stage
  typedef struct packed {
    logic               cut;
    logic               odd;
    logic               phantom;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               parity;
    logic [COORD_W-1:0] line;
    logic               init;
    logic               pad;
    logic [PIX_W-1:0]   luma;
    logic [COUNT_W-1:0] count_next;
    logic               pad_any;
    logic [PIX_W-1:0]   sample_cb;
    logic [PIX_W-1:0]   sample_cr;
    logic [CMU_W-1:0]   cb;
    logic [CMU_W-1:0]   cr;
  } egb_engine_tail_t;

  logic [MATCH_STAGE:1] valid_head_q;
  logic trk_valid_q;

  // datapath
  logic [ALPHA_W-1:0] match_chroma_rate_s2;
  egb_engine_comp_t [SLOTS-1:0] match_update_comp_s10;
  logic match_update_matched_s10;
  logic [1:0] match_update_slot_s10;
  logic [ALPHA_W-1:0] match_update_rate_s10;
  logic signed [UPD_DIST_W-1:0] match_update_dist_s10;
  logic [VAR_ERR_W-1:0] match_update_dist2_s10;
  logic match_top_bg_s9;
  logic match_top_matched_s9;
  logic [1:0] match_top_slot_s9;
  logic [RES_MU_W-1:0] match_top_mu_rank0_s9;
  logic match_top_near_rank0_s9;
  logic [RES_MU_W-1:0] match_top_mu_match_s9;
  logic [CONF_W-1:0] match_top_confidence_s9;
  logic [PIX_W-1:0] match_top_trk_mu0_s9;
  logic match_top_w0_stable_s9;
  logic chroma_top_fg_s9;
  logic [RES_MU_W-1:0] chroma_top_cb_result_s9;
  logic [RES_MU_W-1:0] chroma_top_cr_result_s9;
  logic [CMU_W-1:0] chroma_top_cb_keep_s9;
  logic [CMU_W-1:0] chroma_top_cr_keep_s9;
  logic [CMU_W-1:0] chroma_top_cb_learn_s9;
  logic [CMU_W-1:0] chroma_top_cr_learn_s9;
  egb_engine_comp_t [SLOTS-1:0] update_sort_comp_s21;
  egb_pix_model_t sort_top_model_s27;
  logic learn_s0;

  assign learn_s0 = top_pipe_beat_s0.odd ? top_pipe_pair_s0.learn_odd : top_pipe_pair_s0.learn_even;

  egb_engine_match u_match (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frame_const             (frame_const),
      .top_match_valid_s0      (top_pipe_valid_s0),
      .top_match_parity_s0     (top_pipe_beat_s0.pix.parity),
      .top_match_learn_s0      (learn_s0),
      .top_match_luma_s0       (top_pipe_beat_s0.pix.luma),
      .top_match_model_s0      (top_pipe_model_s0),
      .top_match_count_s0      (top_pipe_pair_s0.count),
      .top_match_gain_s0       (top_pipe_gain_s0),
      .match_chroma_rate_s2    (match_chroma_rate_s2),
      .match_update_comp_s10   (match_update_comp_s10),
      .match_update_matched_s10(match_update_matched_s10),
      .match_update_slot_s10   (match_update_slot_s10),
      .match_update_rate_s10   (match_update_rate_s10),
      .match_update_dist_s10   (match_update_dist_s10),
      .match_update_dist2_s10  (match_update_dist2_s10),
      .match_top_bg_s9         (match_top_bg_s9),
      .match_top_matched_s9    (match_top_matched_s9),
      .match_top_slot_s9       (match_top_slot_s9),
      .match_top_mu_rank0_s9   (match_top_mu_rank0_s9),
      .match_top_near_rank0_s9 (match_top_near_rank0_s9),
      .match_top_mu_match_s9   (match_top_mu_match_s9),
      .match_top_confidence_s9 (match_top_confidence_s9),
      .match_top_trk_mu0_s9    (match_top_trk_mu0_s9),
      .match_top_w0_stable_s9  (match_top_w0_stable_s9)
  );

  egb_engine_chroma u_chroma (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .frame_const            (frame_const),
      .top_chroma_valid_s0    (top_pipe_valid_s0),
      .top_chroma_parity_s0   (top_pipe_beat_s0.pix.parity),
      .top_chroma_pad_s0      (top_pipe_pair_s0.pad_any),
      .top_chroma_pair_s0     (top_pipe_beat_s0.pix.x[COORD_W-1:1]),
      .top_chroma_line_s0     (top_pipe_beat_s0.pix.line),
      .top_chroma_cb_s0       (top_pipe_pair_s0.cb),
      .top_chroma_cr_s0       (top_pipe_pair_s0.cr),
      .top_chroma_sample_cb_s0(top_pipe_pair_s0.sample_cb),
      .top_chroma_sample_cr_s0(top_pipe_pair_s0.sample_cr),
      .top_chroma_gain_s0     (top_pipe_gain_s0),
      .match_chroma_rate_s2   (match_chroma_rate_s2),
      .chroma_top_fg_s9       (chroma_top_fg_s9),
      .chroma_top_cb_result_s9(chroma_top_cb_result_s9),
      .chroma_top_cr_result_s9(chroma_top_cr_result_s9),
      .chroma_top_cb_keep_s9  (chroma_top_cb_keep_s9),
      .chroma_top_cr_keep_s9  (chroma_top_cr_keep_s9),
      .chroma_top_cb_learn_s9 (chroma_top_cb_learn_s9),
      .chroma_top_cr_learn_s9 (chroma_top_cr_learn_s9)
  );

  // beat fields up to the match stage
  egb_engine_beat_t [MATCH_STAGE:1] beat_head_q;
  egb_engine_pair_t [MATCH_STAGE:1] pair_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_head_q <= '0;
    end else begin
      valid_head_q <= {valid_head_q[MATCH_STAGE-1:1], top_pipe_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (top_pipe_valid_s0) begin
      beat_head_q[1] <= top_pipe_beat_s0;
      pair_head_q[1] <= top_pipe_pair_s0;
    end
    for (int stage = 2; stage <= MATCH_STAGE; stage++) begin
      if (valid_head_q[stage-1]) begin
        beat_head_q[stage] <= beat_head_q[stage-1];
        pair_head_q[stage] <= pair_head_q[stage-1];
      end
    end
  end

  // stage 10: results, tracker sample, chroma choice
  egb_engine_beat_t beat_s9;
  logic bg_s10;
  logic chroma_learn_s9;
  egb_result_t result_s9;
  egb_track_sample_t sample_s9;
  egb_engine_tail_t tail_s9;

  assign beat_s9 = beat_head_q[MATCH_STAGE];

  // the even pixel of a pair is always one stage ahead of its odd pixel
  assign chroma_learn_s9 = beat_s9.odd && frame_const[beat_s9.pix.parity].color && pair_head_q[MATCH_STAGE].learn_even
      && pair_head_q[MATCH_STAGE].learn_odd && bg_s10 && match_top_bg_s9;

  always_comb begin
    result_s9 = '0;
    result_s9.cut = beat_s9.pix.cut;
    result_s9.sof = beat_s9.pix.sof;
    result_s9.eol = beat_s9.pix.eol;
    result_s9.eof = beat_s9.pix.eof;
    result_s9.parity = beat_s9.pix.parity;
    result_s9.line = beat_s9.pix.line;
    sample_s9 = '0;
    sample_s9.cut = beat_s9.pix.cut;
    sample_s9.sof = beat_s9.pix.sof;
    sample_s9.eof = beat_s9.pix.eof;
    sample_s9.parity = beat_s9.pix.parity;
    sample_s9.line = beat_s9.pix.line;
    if (beat_s9.pix.cut) begin
      result_s9.x = frame_const[beat_s9.pix.parity].width;
    end else begin
      result_s9.pad = beat_s9.pix.pad;
      result_s9.zone_hit = beat_s9.pix.zone_hit;
      result_s9.x = beat_s9.pix.x;
      result_s9.luma = beat_s9.pix.luma;
      result_s9.chroma = beat_s9.pix.chroma;
      sample_s9.luma = beat_s9.pix.luma;
      if (pair_head_q[MATCH_STAGE].init) begin
        result_s9.fg = 1'b0;
        result_s9.matched = !beat_s9.pix.pad;
        result_s9.match_rank = 2'd0;
        result_s9.mu_match = RES_MU_W'(beat_s9.pix.luma) << RES_MU_FRAC;
        result_s9.mu_rank0 = RES_MU_W'(beat_s9.pix.luma) << RES_MU_FRAC;
        result_s9.near_rank0 = !beat_s9.pix.pad;
        result_s9.cmu_cb = RES_MU_W'(pair_head_q[MATCH_STAGE].sample_cb) << RES_MU_FRAC;
        result_s9.cmu_cr = RES_MU_W'(pair_head_q[MATCH_STAGE].sample_cr) << RES_MU_FRAC;
        result_s9.confidence = beat_s9.pix.pad ? '0 : CONF_FULL;
        sample_s9.mu0 = beat_s9.pix.luma;
        sample_s9.stable = 1'b0;
      end else begin
        result_s9.fg = !beat_s9.pix.pad && (!match_top_bg_s9 || chroma_top_fg_s9);
        result_s9.matched = match_top_matched_s9;
        result_s9.match_rank = match_top_slot_s9;
        result_s9.mu_match = match_top_mu_match_s9;
        result_s9.mu_rank0 = match_top_mu_rank0_s9;
        result_s9.near_rank0 = !beat_s9.pix.pad && match_top_near_rank0_s9;
        result_s9.cmu_cb = chroma_top_cb_result_s9;
        result_s9.cmu_cr = chroma_top_cr_result_s9;
        result_s9.confidence = match_top_confidence_s9;
        sample_s9.mu0 = match_top_trk_mu0_s9;
        sample_s9.stable = !beat_s9.pix.pad && !beat_s9.pix.freeze && match_top_w0_stable_s9
            && (beat_s9.pix.luma != '0) && (beat_s9.pix.luma != PIX_MAX)
            && (match_top_trk_mu0_s9 != '0) && (match_top_trk_mu0_s9 != PIX_MAX);
      end
    end
  end

  always_comb begin
    tail_s9.cut = beat_s9.pix.cut;
    tail_s9.odd = beat_s9.odd;
    tail_s9.phantom = beat_s9.phantom;
    tail_s9.sof = beat_s9.pix.sof;
    tail_s9.eol = beat_s9.pix.eol;
    tail_s9.eof = beat_s9.pix.eof;
    tail_s9.parity = beat_s9.pix.parity;
    tail_s9.line = beat_s9.pix.line;
    tail_s9.init = pair_head_q[MATCH_STAGE].init;
    tail_s9.pad = beat_s9.pix.pad;
    tail_s9.luma = beat_s9.pix.luma;
    tail_s9.count_next = pair_head_q[MATCH_STAGE].count_next;
    tail_s9.pad_any = pair_head_q[MATCH_STAGE].pad_any;
    tail_s9.sample_cb = pair_head_q[MATCH_STAGE].sample_cb;
    tail_s9.sample_cr = pair_head_q[MATCH_STAGE].sample_cr;
    tail_s9.cb = chroma_learn_s9 ? chroma_top_cb_learn_s9 : chroma_top_cb_keep_s9;
    tail_s9.cr = chroma_learn_s9 ? chroma_top_cr_learn_s9 : chroma_top_cr_keep_s9;
  end

  logic out_valid_q;
  egb_result_t result_q;
  egb_track_sample_t sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      trk_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid_head_q[MATCH_STAGE] && !beat_s9.phantom;
      trk_valid_q <= valid_head_q[MATCH_STAGE] && !beat_s9.phantom;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_head_q[MATCH_STAGE]) begin
      result_q <= result_s9;
      sample_q <= sample_s9;
      bg_s10   <= match_top_bg_s9;
    end
  end

  assign eng_out_valid = out_valid_q;
  assign eng_out_result = result_q;
  assign eng_trk_sample = sample_q;
  assign pipe_top_trk_valid = trk_valid_q;
  assign pipe_top_valid_head = valid_head_q;

  // beat fields behind the match stage
  logic [LAST_STAGE:OUT_STAGE] valid_tail_q;
  egb_engine_tail_t [PACK_STAGE:OUT_STAGE] tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_tail_q <= '0;
    end else begin
      valid_tail_q <= {valid_tail_q[LAST_STAGE-1:OUT_STAGE], valid_head_q[MATCH_STAGE]};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_head_q[MATCH_STAGE]) begin
      tail_q[OUT_STAGE] <= tail_s9;
    end
    for (int stage = OUT_STAGE + 1; stage <= PACK_STAGE; stage++) begin
      if (valid_tail_q[stage-1]) begin
        tail_q[stage] <= tail_q[stage-1];
      end
    end
  end

  egb_engine_update u_update (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frame_const             (frame_const),
      .top_update_valid_s10    (valid_tail_q[OUT_STAGE]),
      .top_update_parity_s10   (tail_q[OUT_STAGE].parity),
      .match_update_comp_s10   (match_update_comp_s10),
      .match_update_matched_s10(match_update_matched_s10),
      .match_update_slot_s10   (match_update_slot_s10),
      .match_update_rate_s10   (match_update_rate_s10),
      .match_update_dist_s10   (match_update_dist_s10),
      .match_update_dist2_s10  (match_update_dist2_s10),
      .update_sort_comp_s21    (update_sort_comp_s21)
  );

  egb_engine_sort u_sort (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_const         (frame_const),
      .top_sort_valid_s21  (valid_tail_q[SORT_STAGE]),
      .top_sort_parity_s21 (tail_q[SORT_STAGE].parity),
      .update_sort_comp_s21(update_sort_comp_s21),
      .sort_top_model_s27  (sort_top_model_s27)
  );

  // stage 28: record assembly
  egb_pix_model_t model_s27;
  logic [CMU_W-1:0] cb_s27;
  logic [CMU_W-1:0] cr_s27;
  logic [COUNT_W-1:0] count_s27;
  egb_pix_model_t even_model_q;
  logic even_sof_q;


  always_comb begin
    model_s27 = sort_top_model_s27;
    cb_s27 = tail_q[PACK_STAGE].cb;
    cr_s27 = tail_q[PACK_STAGE].cr;
    count_s27 = tail_q[PACK_STAGE].count_next;
    if (tail_q[PACK_STAGE].init) begin
      model_s27 = '0;
      model_s27.w0 = WEIGHT_ONE;
      model_s27.mu0 = MU0_W'(tail_q[PACK_STAGE].luma) << MU0_FRAC;
      model_s27.var0 = frame_const[tail_q[PACK_STAGE].parity].var_init;
      cb_s27 = CMU_W'(tail_q[PACK_STAGE].sample_cb) << CMU_FRAC;
      cr_s27 = CMU_W'(tail_q[PACK_STAGE].sample_cr) << CMU_FRAC;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_tail_q[PACK_STAGE] && !tail_q[PACK_STAGE].odd && !tail_q[PACK_STAGE].cut) begin
      even_model_q <= model_s27;
      even_sof_q   <= tail_q[PACK_STAGE].sof;
    end
  end

  logic wb_valid_q;
  egb_wb_rec_t wb_rec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= valid_tail_q[PACK_STAGE] && (tail_q[PACK_STAGE].odd || tail_q[PACK_STAGE].cut);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_tail_q[PACK_STAGE] && (tail_q[PACK_STAGE].odd || tail_q[PACK_STAGE].cut)) begin
      wb_rec_q <= '0;
      wb_rec_q.cut <= tail_q[PACK_STAGE].cut;
      wb_rec_q.parity <= tail_q[PACK_STAGE].parity;
      wb_rec_q.line <= tail_q[PACK_STAGE].line;
      wb_rec_q.eol <= tail_q[PACK_STAGE].eol;
      wb_rec_q.eof <= tail_q[PACK_STAGE].eof;
      if (tail_q[PACK_STAGE].cut) begin
        wb_rec_q.sof <= tail_q[PACK_STAGE].sof;
      end else begin
        wb_rec_q.sof <= even_sof_q;
        wb_rec_q.rec.count <= count_s27;
        wb_rec_q.rec.cb <= cb_s27;
        wb_rec_q.rec.cr <= cr_s27;
        wb_rec_q.rec.pix1 <= model_s27;
        wb_rec_q.rec.pix0 <= even_model_q;
      end
    end
  end

  logic parity_last_q;

  always_ff @(posedge clk) begin
    if (valid_tail_q[PACK_STAGE]) begin
      parity_last_q <= tail_q[PACK_STAGE].parity;
    end
  end

  assign eng_wb_valid = wb_valid_q;
  assign eng_wb_rec = wb_rec_q;
  assign pipe_top_valid_last = valid_tail_q[LAST_STAGE];
  assign pipe_top_parity_last = parity_last_q;

endmodule

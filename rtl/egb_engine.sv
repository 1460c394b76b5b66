module egb_engine
  import egb_pkg::*;
  import egb_engine_pkg::*;
#(
    parameter int unsigned WB_CREDITS  = 128,
    parameter int unsigned OUT_CREDITS = 64
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    fc_eng_valid,
    output logic                    fc_eng_ready,
    input  egb_pix_t                fc_eng_pix,
    input  egb_snap_t         [1:0] fc_snap,
    input  logic                    fetch_eng_valid,
    output logic                    fetch_eng_ready,
    input  egb_fetch_rec_t          fetch_eng_rec,
    output logic                    eng_fetch_cut,
    output logic                    eng_wb_valid,
    output egb_wb_rec_t             eng_wb_rec,
    input  logic                    wb_eng_credit,
    output logic                    eng_out_valid,
    output egb_result_t             eng_out_result,
    input  logic                    out_eng_credit,
    output logic                    eng_trk_valid,
    output egb_track_sample_t       eng_trk_sample,
    input  egb_gain_t               trk_eng_gain,
    input  logic                    trk_eng_ready,
    output egb_snap_t         [1:0] eng_snap,
    output logic                    eng_fc_idle,
    output logic                    eng_regs_read_error
);

  localparam int unsigned MATCH_STAGE = 9;
  localparam int unsigned OUT_STAGE = MATCH_STAGE + 1;
  localparam int unsigned SORT_STAGE = 21;
  localparam int unsigned PACK_STAGE = 27;
  localparam int unsigned LAST_STAGE = PACK_STAGE + 1;
  localparam int unsigned WB_CREDIT_W = $clog2(WB_CREDITS + 1);
  localparam int unsigned OUT_CREDIT_W = $clog2(OUT_CREDITS + 1);
  localparam int unsigned FLIGHT_W = $clog2(LAST_STAGE + 2);
  localparam logic [CONF_W-1:0] CONF_FULL = '1;
  localparam logic [VAR12_W-1:0] VAR12_MAX = '1;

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

  // frame constants, from the engine's own fields of the configuration, with the variance
  // initial value clamped only to the ceiling and the slot 1 and 2 floor left unset
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic egb_engine_const_t frame_constants(input egb_cfg_t cfg,
                                                        input logic [FRAME_SEQ_W-1:0] seq);
    egb_engine_const_t result;
    result.color = cfg.color;
    result.alpha = cfg.alpha;
    result.fast_count = cfg.fast_count;
    result.k2 = cfg.k2;
    result.bg_thresh = cfg.bg_thresh;
    result.init_weight = cfg.init_weight;
    result.var_init = (cfg.init_var > cfg.var_max) ? cfg.var_max : cfg.init_var;
    result.var_floor = (cfg.var_min == '0) ? VAR_W'(1) : cfg.var_min;
    result.var_ceil = cfg.var_max;
    result.var12_floor = '0;
    result.var12_ceil = VAR12_W'(cfg.var_max >> VAR_PROMOTE);
    result.chroma_thresh = cfg.chroma_thresh;
    result.seq = seq;
    result.width = cfg.width;
    return result;
  endfunction

  // slot 1 and 2 floor before its saturation, a floor of zero counts as one
  function automatic logic [VAR_W:0] floor12_wide(input egb_cfg_t cfg);
    logic [VAR_W:0] rounded;
    rounded = ((VAR_W + 1)'(cfg.var_min) + (VAR_W + 1)'((1 << VAR_PROMOTE) - 1)) >> VAR_PROMOTE;
    return (cfg.var_min == '0) ? (VAR_W + 1)'(1) : rounded;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic egb_engine_const_t frame_constants_final(input egb_engine_const_t early,
                                                              input logic [VAR_W:0] floor12);
    egb_engine_const_t result;
    result = early;
    result.var_init = (early.var_init < early.var_floor) ? early.var_floor : early.var_init;
    result.var12_floor = (floor12 > (VAR_W + 1)'(VAR12_MAX)) ? VAR12_MAX : VAR12_W'(floor12);
    return result;
  endfunction

  // issue
  logic hold_valid_q;
  egb_pix_t hold_pix_q;
  egb_fetch_rec_t hold_rec_q;
  logic [GAIN_W-1:0] hold_gain_q;
  logic hold_line_init_q;
  logic odd_valid_q;
  egb_engine_beat_t odd_beat_q;
  egb_engine_pair_t odd_pair_q;
  egb_pix_model_t odd_model_q;
  logic [GAIN_W-1:0] odd_gain_q;
  logic [WB_CREDIT_W-1:0] wb_credit_q;
  logic [OUT_CREDIT_W-1:0] out_credit_q;
  logic [1:0][FLIGHT_W-1:0] flight_q;
  logic wb_credit_one_q;
  logic out_credit_one_q;
  logic out_credit_two_q;
  logic [1:0] flight_empty_q;
  egb_gain_t gain_q;
  egb_engine_const_t [1:0] const_q;
  egb_snap_t [1:0] snap_q;
  logic valid_s0;
  logic [MATCH_STAGE:1] valid_head_q;
  logic trk_valid_q;

  logic fc_cut;
  logic fc_odd;
  logic fc_even;
  logic slot_free;
  logic head_empty;
  logic sof_clear;
  logic even_issue;
  logic odd_issue;
  logic pair_launch;
  logic half_pair;
  logic cut_issue;
  logic issue_sof;

  assign fc_cut = fc_eng_valid && fc_eng_pix.cut;
  assign fc_odd = fc_eng_valid && !fc_eng_pix.cut && fc_eng_pix.x[0];
  assign fc_even = fc_eng_valid && !fc_eng_pix.cut && !fc_eng_pix.x[0];
  assign slot_free = !odd_valid_q;
  assign half_pair = fc_cut;

  // a frame starts only once every sample of the previous frame has reached the tracker, so
  // trk_eng_ready already reflects that frame's end
  assign head_empty = !odd_valid_q && !valid_s0 && (valid_head_q == '0) && !trk_valid_q;
  assign sof_clear = !fc_eng_pix.sof
      || (trk_eng_ready && head_empty && flight_empty_q[fc_eng_pix.parity]);

  // the even pixel is issued with its record and both output credits, and waits for its odd
  // pixel so that the pair enters the pipeline on two consecutive cycles
  assign even_issue = fc_even && !hold_valid_q && fetch_eng_valid && wb_credit_one_q
      && out_credit_two_q && sof_clear;
  assign pair_launch = hold_valid_q && slot_free && (fc_odd || fc_cut);
  assign odd_issue = pair_launch && !half_pair;
  assign cut_issue = !hold_valid_q && slot_free && fc_cut && wb_credit_one_q && out_credit_one_q;
  assign issue_sof = even_issue && fc_eng_pix.sof;

  assign fc_eng_ready = even_issue || odd_issue || cut_issue;
  assign fetch_eng_ready = even_issue;

  // pair decisions
  egb_pix_t odd_pix;
  egb_engine_pair_t pair_info;
  egb_gain_t gain_frame;

  always_comb begin
    odd_pix = fc_eng_pix;
    if (half_pair) begin
      odd_pix = '0;
      odd_pix.pad = 1'b1;
      odd_pix.parity = hold_pix_q.parity;
      odd_pix.x = hold_pix_q.x | COORD_W'(1);
      odd_pix.line = hold_pix_q.line;
      odd_pix.luma = VOID_LUMA;
      odd_pix.chroma = VOID_CHROMA;
    end
  end

  always_comb begin
    logic err_or_empty;
    err_or_empty = hold_rec_q.err || (hold_rec_q.rec.count == '0);
    pair_info.init = hold_pix_q.init || odd_pix.init || hold_line_init_q || err_or_empty;
    pair_info.pad_any = hold_pix_q.pad || odd_pix.pad;
    pair_info.learn_even = !pair_info.init && !hold_pix_q.pad && !hold_pix_q.freeze;
    pair_info.learn_odd = !pair_info.init && !odd_pix.pad && !odd_pix.freeze;
    pair_info.count = hold_rec_q.rec.count;
    if (pair_info.init) begin
      pair_info.count_next = pair_info.pad_any ? '0 : COUNT_W'(1);
    end else if ((pair_info.learn_even || pair_info.learn_odd)
                 && (hold_rec_q.rec.count != COUNT_MAX)) begin
      pair_info.count_next = hold_rec_q.rec.count + COUNT_W'(1);
    end else begin
      pair_info.count_next = hold_rec_q.rec.count;
    end
    pair_info.cb = hold_rec_q.rec.cb;
    pair_info.cr = hold_rec_q.rec.cr;
    pair_info.sample_cb = hold_pix_q.chroma;
    pair_info.sample_cr = odd_pix.chroma;
  end

  // the held gain is only loaded when the pixel is issued, so the start of frame alone picks the
  // tracker's gain and the issue decision stays off this path
  assign gain_frame = fc_eng_pix.sof ? trk_eng_gain : gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (even_issue) begin
      hold_valid_q <= 1'b1;
    end else if (pair_launch) begin
      hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (even_issue) begin
      hold_pix_q <= fc_eng_pix;
      hold_rec_q <= fetch_eng_rec;
      hold_gain_q <= gain_frame.gain;
      hold_line_init_q <= (fc_eng_pix.line >= gain_frame.init_line);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_valid_q <= 1'b0;
    end else if (pair_launch || odd_valid_q) begin
      odd_valid_q <= pair_launch;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_launch) begin
      odd_beat_q.pix <= odd_pix;
      odd_beat_q.odd <= 1'b1;
      odd_beat_q.phantom <= half_pair;
      odd_pair_q <= pair_info;
      odd_model_q <= hold_rec_q.rec.pix1;
      odd_gain_q <= hold_gain_q;
    end
  end

  // credits and occupancy, the odd credit of a half pair is handed back
  logic [1:0] out_spend;
  logic out_refund;
  logic wb_spend;
  logic [3:0] out_events;
  logic [OUT_CREDIT_W-1:0] out_delta;

  assign out_spend  = even_issue ? 2'd2 : (cut_issue ? 2'd1 : 2'd0);
  assign out_refund = pair_launch && half_pair;
  assign wb_spend   = even_issue || cut_issue;
  assign out_events = {out_spend, out_eng_credit, out_refund};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_credit_q <= WB_CREDIT_W'(WB_CREDITS);
    end else if (wb_spend != wb_eng_credit) begin
      wb_credit_q <= wb_spend ? wb_credit_q - WB_CREDIT_W'(1) : wb_credit_q + WB_CREDIT_W'(1);
    end
  end

  // net change of the output credits, looked up so that the counter takes a single add
  always_comb begin
    case (out_events)
      4'b00_01, 4'b00_10, 4'b01_11: out_delta = OUT_CREDIT_W'(1);
      4'b00_11: out_delta = OUT_CREDIT_W'(2);
      4'b01_00, 4'b10_01, 4'b10_10: out_delta = '1;
      4'b10_00: out_delta = ~OUT_CREDIT_W'(1);
      default: out_delta = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_q <= OUT_CREDIT_W'(OUT_CREDITS);
    end else if (out_delta != '0) begin
      out_credit_q <= out_credit_q + out_delta;
    end
  end

  // credit levels a clock ahead, so the issue decision takes flags rather than compares
  logic wb_credit_one_next;
  logic out_credit_one_next;
  logic out_credit_two_next;

  always_comb begin
    case ({
      wb_spend, wb_eng_credit
    })
      2'b01:   wb_credit_one_next = 1'b1;
      2'b10:   wb_credit_one_next = (wb_credit_q >= WB_CREDIT_W'(2));
      default: wb_credit_one_next = wb_credit_one_q;
    endcase
  end

  always_comb begin
    case (out_events)
      4'b00_11: begin
        out_credit_one_next = 1'b1;
        out_credit_two_next = 1'b1;
      end
      4'b00_01, 4'b00_10, 4'b01_11: begin
        out_credit_one_next = 1'b1;
        out_credit_two_next = out_credit_one_q;
      end
      4'b01_00, 4'b10_01, 4'b10_10: begin
        out_credit_one_next = out_credit_two_q;
        out_credit_two_next = (out_credit_q >= OUT_CREDIT_W'(3));
      end
      4'b10_00: begin
        out_credit_one_next = (out_credit_q >= OUT_CREDIT_W'(3));
        out_credit_two_next = (out_credit_q >= OUT_CREDIT_W'(4));
      end
      default: begin
        out_credit_one_next = out_credit_one_q;
        out_credit_two_next = out_credit_two_q;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_credit_one_q  <= (WB_CREDITS >= 1);
      out_credit_one_q <= (OUT_CREDITS >= 1);
      out_credit_two_q <= (OUT_CREDITS >= 2);
    end else begin
      wb_credit_one_q  <= wb_credit_one_next;
      out_credit_one_q <= out_credit_one_next;
      out_credit_two_q <= out_credit_two_next;
    end
  end

  // frame snapshot and gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
      gain_q <= '0;
    end else if (issue_sof) begin
      snap_q[fc_eng_pix.parity] <= fc_snap[fc_eng_pix.parity];
      gain_q <= trk_eng_gain;
    end
  end

  // the frame constants settle over two cycles, which is still before the first pixel of the
  // frame can reach stage 0, one cycle behind its odd pixel
  logic const_pending_q;
  logic const_parity_q;
  egb_engine_const_t const_early_q;
  logic [VAR_W:0] const_floor12_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_pending_q <= 1'b0;
    end else if (issue_sof || const_pending_q) begin
      const_pending_q <= issue_sof;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_sof) begin
      const_parity_q <= fc_eng_pix.parity;
      const_early_q <= frame_constants(
          fc_snap[fc_eng_pix.parity].cfg, fc_snap[fc_eng_pix.parity].seq
      );
      const_floor12_q <= floor12_wide(fc_snap[fc_eng_pix.parity].cfg);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_q <= '0;
    end else if (const_pending_q) begin
      const_q[const_parity_q] <= frame_constants_final(const_early_q, const_floor12_q);
    end
  end

  assign eng_snap = snap_q;

  // first line that a cut frame leaves incomplete, 0 until the frame issues a pixel
  logic [COORD_W-1:0] cut_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_line_q <= '0;
    end else if (cut_issue) begin
      cut_line_q <= '0;
    end else if (even_issue || odd_issue) begin
      cut_line_q <= fc_eng_pix.eof ? '0
          : (fc_eng_pix.eol ? fc_eng_pix.line + COORD_W'(1) : fc_eng_pix.line);
    end
  end

  // stage 0
  egb_engine_beat_t beat_s0;
  egb_engine_pair_t pair_s0;
  egb_pix_model_t model_s0;
  logic [GAIN_W-1:0] gain_s0;
  logic load_s0;

  assign load_s0 = pair_launch || cut_issue || odd_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= load_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (odd_valid_q) begin
      beat_s0  <= odd_beat_q;
      pair_s0  <= odd_pair_q;
      model_s0 <= odd_model_q;
      gain_s0  <= odd_gain_q;
    end else if (pair_launch) begin
      beat_s0.pix <= hold_pix_q;
      beat_s0.odd <= 1'b0;
      beat_s0.phantom <= 1'b0;
      pair_s0 <= pair_info;
      model_s0 <= hold_rec_q.rec.pix0;
      gain_s0 <= hold_gain_q;
    end else if (cut_issue) begin
      beat_s0.pix <= fc_eng_pix;
      beat_s0.pix.line <= cut_line_q;
      beat_s0.odd <= 1'b0;
      beat_s0.phantom <= 1'b0;
      pair_s0 <= '0;
      model_s0 <= '0;
      gain_s0 <= GAIN_ONE;
    end
  end

  logic [1:0] flight_in;
  logic [1:0] flight_out;
  logic valid_last;
  logic parity_last;
  logic load_parity;

  assign flight_in[0] = load_s0 && !load_parity;
  assign flight_in[1] = load_s0 && load_parity;
  assign flight_out[0] = valid_last && !parity_last;
  assign flight_out[1] = valid_last && parity_last;

  assign load_parity = odd_valid_q ? odd_beat_q.pix.parity
      : (pair_launch ? hold_pix_q.parity : fc_eng_pix.parity);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (flight_in[parity] != flight_out[parity]) begin
          flight_q[parity] <= flight_in[parity] ? flight_q[parity] + FLIGHT_W'(1)
              : flight_q[parity] - FLIGHT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_empty_q <= '1;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (flight_in[parity] && !flight_out[parity]) begin
          flight_empty_q[parity] <= 1'b0;
        end else if (flight_out[parity] && !flight_in[parity]) begin
          flight_empty_q[parity] <= (flight_q[parity] == FLIGHT_W'(1));
        end
      end
    end
  end

  logic read_error_q;
  logic fetch_cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
      fetch_cut_q  <= 1'b0;
    end else begin
      read_error_q <= even_issue && fetch_eng_rec.err;
      fetch_cut_q  <= cut_issue;
    end
  end

  assign eng_regs_read_error = read_error_q;
  assign eng_fetch_cut = fetch_cut_q;
  assign eng_fc_idle = !hold_valid_q && !odd_valid_q && (&flight_empty_q);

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

  assign learn_s0 = beat_s0.odd ? pair_s0.learn_odd : pair_s0.learn_even;

  egb_engine_match u_match (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .frame_const             (const_q),
      .top_match_valid_s0      (valid_s0),
      .top_match_parity_s0     (beat_s0.pix.parity),
      .top_match_learn_s0      (learn_s0),
      .top_match_luma_s0       (beat_s0.pix.luma),
      .top_match_model_s0      (model_s0),
      .top_match_count_s0      (pair_s0.count),
      .top_match_gain_s0       (gain_s0),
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
      .frame_const            (const_q),
      .top_chroma_valid_s0    (valid_s0),
      .top_chroma_parity_s0   (beat_s0.pix.parity),
      .top_chroma_pad_s0      (pair_s0.pad_any),
      .top_chroma_pair_s0     (beat_s0.pix.x[COORD_W-1:1]),
      .top_chroma_line_s0     (beat_s0.pix.line),
      .top_chroma_cb_s0       (pair_s0.cb),
      .top_chroma_cr_s0       (pair_s0.cr),
      .top_chroma_sample_cb_s0(pair_s0.sample_cb),
      .top_chroma_sample_cr_s0(pair_s0.sample_cr),
      .top_chroma_gain_s0     (gain_s0),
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
      valid_head_q <= {valid_head_q[MATCH_STAGE-1:1], valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      beat_head_q[1] <= beat_s0;
      pair_head_q[1] <= pair_s0;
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
  assign chroma_learn_s9 = beat_s9.odd && const_q[beat_s9.pix.parity].color && pair_head_q[MATCH_STAGE].learn_even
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
      result_s9.x = const_q[beat_s9.pix.parity].width;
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

  assign eng_out_valid  = out_valid_q;
  assign eng_out_result = result_q;
  assign eng_trk_valid  = trk_valid_q;
  assign eng_trk_sample = sample_q;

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
      .frame_const             (const_q),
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
      .frame_const         (const_q),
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
      model_s27.var0 = const_q[tail_q[PACK_STAGE].parity].var_init;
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
  assign eng_wb_rec   = wb_rec_q;
  assign valid_last   = valid_tail_q[LAST_STAGE];
  assign parity_last  = parity_last_q;

endmodule

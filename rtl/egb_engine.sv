module egb_engine
  import egb_pkg::*;
  import egb_engine_pkg::*;
#(
    parameter int unsigned WB_CREDITS  = 64,
    parameter int unsigned OUT_CREDITS = 64
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            fc_eng_valid,
    output logic                            fc_eng_ready,
    input  egb_pix_t                        fc_eng_pix,
    input  logic                            fc_eng_map_init,
    input  logic                            fc_eng_map_valid,
    input  logic                            fc_eng_map_invalidate,
    input  logic              [COORD_W-1:0] fc_eng_map_line,
    input  logic                            fc_eng_map_line_init,
    output logic                            eng_fc_skid_empty,
    input  egb_snap_t         [        1:0] fc_snap,
    input  logic                            fetch_eng_valid,
    output logic                            fetch_eng_ready,
    input  egb_fetch_rec_t                  fetch_eng_rec,
    output logic                            eng_fetch_cut,
    output logic                            eng_wb_valid,
    output egb_wb_rec_t                     eng_wb_rec,
    input  logic                            wb_eng_credit,
    output logic                            eng_out_valid,
    output egb_result_t                     eng_out_result,
    input  logic                            out_eng_credit,
    output logic                            eng_trk_valid,
    output egb_track_sample_t               eng_trk_sample,
    input  egb_gain_t                       trk_eng_gain,
    input  logic                            trk_eng_ready,
    output egb_snap_t         [        1:0] eng_snap,
    output logic                            eng_fc_idle,
    output logic                            eng_fc_sof,
    output logic                            eng_regs_read_error
);

  localparam int unsigned WB_CREDIT_W = $clog2(WB_CREDITS + 1);
  localparam int unsigned OUT_CREDIT_W = $clog2(OUT_CREDITS + 1);
  localparam int unsigned FLIGHT_W = $clog2(LAST_STAGE + 2);
  localparam logic [VAR12_W-1:0] VAR12_MAX = '1;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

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

  // input skids
  logic fc_skid_valid;
  logic fc_skid_take;
  egb_pix_t fc_skid_entry;
  egb_pix_t fc_skid_pix;
  logic [SKID_DEPTH-1:0] skid_map_init_q;
  logic [SKID_DEPTH-1:0][COORD_W-1:0] skid_map_line_q;
  logic skid_map_write_q;
  logic skid_map_read_q;
  logic fc_skid_push;
  logic fc_skid_map_init;
  logic fetch_skid_valid;
  logic fetch_skid_take;
  logic fetch_skid_drop;
  egb_fetch_rec_t fetch_skid_rec;
  logic fetch_cut_q;
  // only the bound checker reads them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SKID_COUNT_W-1:0] fc_skid_count;
  logic [SKID_COUNT_W-1:0] fetch_skid_count;
  /* verilator lint_on UNUSEDSIGNAL */

  egb_fifo #(
      .WIDTH($bits(egb_pix_t)),
      .DEPTH(SKID_DEPTH)
  ) u_fc_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fc_eng_valid),
      .push_ready(fc_eng_ready),
      .push_data (fc_eng_pix),
      .pop_valid (fc_skid_valid),
      .pop_ready (fc_skid_take),
      .pop_data  (fc_skid_entry),
      .count     (fc_skid_count)
  );

  // Map bits of the pixel skid, kept beside the entries and pointed to as the skid is.
  // They take a map change a clock after the map, and no pixel of that line issues in
  // that clock. Its record is read only after the writeback's fence passed the line, a
  // clock after the report, and an invalidating start waits for the skid to empty.
  assign fc_skid_push = fc_eng_valid && fc_eng_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_map_write_q <= 1'b0;
      skid_map_read_q  <= 1'b0;
    end else begin
      if (fc_skid_push) begin
        skid_map_write_q <= !skid_map_write_q;
      end
      if (fc_skid_take) begin
        skid_map_read_q <= !skid_map_read_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SKID_DEPTH; entry++) begin
      if (fc_skid_push && (skid_map_write_q == entry[0])) begin
        skid_map_init_q[entry] <= fc_eng_map_init;
        skid_map_line_q[entry] <= fc_eng_pix.line;
      end else if (fc_eng_map_invalidate) begin
        skid_map_init_q[entry] <= 1'b1;
      end else if (fc_eng_map_valid && (skid_map_line_q[entry] == fc_eng_map_line)) begin
        skid_map_init_q[entry] <= fc_eng_map_line_init;
      end
    end
  end

  assign fc_skid_map_init  = skid_map_init_q[skid_map_read_q] && !fc_skid_entry.cut;
  assign eng_fc_skid_empty = !fc_skid_valid;

  always_comb begin
    fc_skid_pix = fc_skid_entry;
    fc_skid_pix.init = fc_skid_entry.init || fc_skid_map_init;
  end

  egb_fifo #(
      .WIDTH($bits(egb_fetch_rec_t)),
      .DEPTH(SKID_DEPTH)
  ) u_fetch_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_eng_valid),
      .push_ready(fetch_eng_ready),
      .push_data (fetch_eng_rec),
      .pop_valid (fetch_skid_valid),
      .pop_ready (fetch_skid_take),
      .pop_data  (fetch_skid_rec),
      .count     (fetch_skid_count)
  );

  // The fetch flushes its records on the clock after a cut is issued, and can hand over
  // one more on that clock, so the skid is emptied over that clock and the next.
  logic fetch_cut_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_cut_late_q <= 1'b0;
    end else begin
      fetch_cut_late_q <= fetch_cut_q;
    end
  end

  assign fetch_skid_drop = fetch_cut_q || fetch_cut_late_q;

  // issue
  logic hold_valid_q;
  egb_pix_t hold_pix_q;
  egb_fetch_rec_t hold_rec_q;
  logic [GAIN_W-1:0] hold_gain_q;
  logic hold_line_init_q;
  logic hold_line_fresh_q;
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

  assign fc_cut = fc_skid_valid && fc_skid_pix.cut;
  assign fc_odd = fc_skid_valid && !fc_skid_pix.cut && fc_skid_pix.x[0];
  assign fc_even = fc_skid_valid && !fc_skid_pix.cut && !fc_skid_pix.x[0];
  assign slot_free = !odd_valid_q;
  assign half_pair = fc_cut;

  // a frame starts only once every sample of the previous frame has reached the tracker, so
  // trk_eng_ready already reflects that frame's end
  assign head_empty = !odd_valid_q && !valid_s0 && (valid_head_q == '0) && !trk_valid_q;
  assign sof_clear = !fc_skid_pix.sof
      || (trk_eng_ready && head_empty && flight_empty_q[fc_skid_pix.parity]);

  // the even pixel is issued with its record and both output credits, and waits for its odd
  // pixel so that the pair enters the pipeline on two consecutive cycles
  assign even_issue = fc_even && !hold_valid_q && fetch_skid_valid && wb_credit_one_q
      && out_credit_two_q && sof_clear;
  assign pair_launch = hold_valid_q && slot_free && (fc_odd || fc_cut);
  assign odd_issue = pair_launch && !half_pair;
  assign cut_issue = !hold_valid_q && slot_free && fc_cut && wb_credit_one_q && out_credit_one_q;
  assign issue_sof = even_issue && fc_skid_pix.sof;

  assign fc_skid_take = even_issue || odd_issue || cut_issue;
  assign fetch_skid_take = even_issue || fetch_skid_drop;

  // pair decisions
  egb_pix_t odd_pix;
  egb_engine_pair_t pair_info;
  egb_gain_t gain_frame;

  always_comb begin
    odd_pix = fc_skid_pix;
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
  assign gain_frame = fc_skid_pix.sof ? trk_eng_gain : gain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (even_issue || pair_launch) begin
      hold_valid_q <= even_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (even_issue) begin
      hold_pix_q <= fc_skid_pix;
      hold_rec_q <= fetch_skid_rec;
      hold_gain_q <= gain_frame.gain;
      hold_line_init_q <= (fc_skid_pix.line >= gain_frame.init_line);
      hold_line_fresh_q <= (fc_skid_pix.line >= gain_frame.fresh_line);
    end
  end

  // the lines that the previous frame initialized already hold the lighting of its gain
  logic [GAIN_W-1:0] hold_pair_gain;

  assign hold_pair_gain = (hold_line_fresh_q && !hold_line_init_q) ? GAIN_ONE : hold_gain_q;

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
      odd_gain_q <= hold_pair_gain;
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
      snap_q[fc_skid_pix.parity] <= fc_snap[fc_skid_pix.parity];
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
      const_parity_q <= fc_skid_pix.parity;
      const_early_q <= frame_constants(
          fc_snap[fc_skid_pix.parity].cfg, fc_snap[fc_skid_pix.parity].seq
      );
      const_floor12_q <= floor12_wide(fc_snap[fc_skid_pix.parity].cfg);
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
    end else if (cut_issue || even_issue || odd_issue) begin
      cut_line_q <= (cut_issue || fc_skid_pix.eof) ? '0
          : (fc_skid_pix.eol ? fc_skid_pix.line + COORD_W'(1) : fc_skid_pix.line);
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

  egb_engine_beat_t issue_beat;
  egb_engine_pair_t issue_pair;
  egb_pix_model_t issue_model;
  logic [GAIN_W-1:0] issue_gain;

  // the odd pixel of a pair, its even pixel, or a cut marker
  always_comb begin
    if (odd_valid_q) begin
      issue_beat  = odd_beat_q;
      issue_pair  = odd_pair_q;
      issue_model = odd_model_q;
      issue_gain  = odd_gain_q;
    end else if (pair_launch) begin
      issue_beat.pix = hold_pix_q;
      issue_beat.odd = 1'b0;
      issue_beat.phantom = 1'b0;
      issue_pair = pair_info;
      issue_model = hold_rec_q.rec.pix0;
      issue_gain = hold_pair_gain;
    end else begin
      issue_beat.pix = fc_skid_pix;
      issue_beat.pix.line = cut_line_q;
      issue_beat.odd = 1'b0;
      issue_beat.phantom = 1'b0;
      issue_pair = '0;
      issue_model = '0;
      issue_gain = GAIN_ONE;
    end
  end

  always_ff @(posedge clk) begin
    if (load_s0) begin
      beat_s0  <= issue_beat;
      pair_s0  <= issue_pair;
      model_s0 <= issue_model;
      gain_s0  <= issue_gain;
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
      : (pair_launch ? hold_pix_q.parity : fc_skid_pix.parity);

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
        if (flight_in[parity] != flight_out[parity]) begin
          flight_empty_q[parity] <= flight_out[parity] && (flight_q[parity] == FLIGHT_W'(1));
        end
      end
    end
  end

  logic read_error_q;
  logic sof_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_q <= 1'b0;
      fetch_cut_q  <= 1'b0;
      sof_issued_q <= 1'b0;
    end else begin
      read_error_q <= even_issue && fetch_skid_rec.err;
      fetch_cut_q  <= cut_issue;
      sof_issued_q <= issue_sof;
    end
  end

  assign eng_regs_read_error = read_error_q;
  assign eng_fetch_cut = fetch_cut_q;
  assign eng_fc_sof = sof_issued_q;
  assign eng_fc_idle = !fc_skid_valid && !fetch_skid_valid && !hold_valid_q && !odd_valid_q && (&flight_empty_q);

  // stages 1 to 28
  egb_engine_pipe u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .frame_const         (const_q),
      .top_pipe_valid_s0   (valid_s0),
      .top_pipe_beat_s0    (beat_s0),
      .top_pipe_pair_s0    (pair_s0),
      .top_pipe_model_s0   (model_s0),
      .top_pipe_gain_s0    (gain_s0),
      .pipe_top_valid_head (valid_head_q),
      .pipe_top_trk_valid  (trk_valid_q),
      .pipe_top_valid_last (valid_last),
      .pipe_top_parity_last(parity_last),
      .eng_out_valid       (eng_out_valid),
      .eng_out_result      (eng_out_result),
      .eng_trk_sample      (eng_trk_sample),
      .eng_wb_valid        (eng_wb_valid),
      .eng_wb_rec          (eng_wb_rec)
  );

  assign eng_trk_valid = trk_valid_q;

endmodule

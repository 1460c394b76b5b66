module egb_tracker
  import egb_pkg::*;
  import egb_tracker_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           eng_trk_valid,
    input  egb_track_sample_t              eng_trk_sample,
    input  egb_snap_t         [       1:0] eng_snap,
    output egb_gain_t                      trk_eng_gain,
    output logic                           trk_eng_ready,
    output logic              [GAIN_W-1:0] trk_regs_gain
);

  function automatic logic [TRK_EXP_W-1:0] leading_one(input logic [PIX_W-1:0] value);
    leading_one = '0;
    for (int bit_index = 0; bit_index < PIX_W; bit_index++) begin
      if (value[bit_index]) begin
        leading_one = TRK_EXP_W'(bit_index);
      end
    end
  endfunction

  // the leading one of the normalized value is dropped
  function automatic logic [TRK_INDEX_W-1:0] table_index(input logic [PIX_W-1:0] value,
                                                         input logic [TRK_EXP_W-1:0] exponent);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PIX_W-1:0] normalized;
    /* verilator lint_on UNUSEDSIGNAL */
    normalized  = value << (TRK_EXP_W'(PIX_W - 1) - exponent);
    table_index = normalized[PIX_W-2-:TRK_INDEX_W];
  endfunction

  // frame configuration
  logic track_en_q;
  logic [TRK_MAJORITY_W-1:0] majority_q;
  logic [GAIN_W-1:0] dead_q;
  logic [GAIN_W-1:0] clamp_lo_q;
  logic [GAIN_W-1:0] clamp_hi_q;

  // frame end
  logic ready_q;
  logic frame_cut_q;
  logic [COORD_W-1:0] cut_line_q;
  egb_gain_t gain_q;

  // sample pipeline
  logic sample_end;
  logic add_s1;
  logic add_s2;
  logic add_s3;
  logic add_s4;
  logic add_s5;
  logic end_s1;
  logic end_s2;
  logic end_s3;
  logic end_s4;
  logic end_s5;
  logic end_s6;
  logic [PIX_W-1:0] luma_s1;
  logic [PIX_W-1:0] luma_s2;
  logic [PIX_W-1:0] luma_s3;
  logic [PIX_W-1:0] luma_s4;
  logic [PIX_W-1:0] luma_s5;
  logic [PIX_W-1:0] mean_s1;
  logic [PIX_W-1:0] mean_s2;
  logic [PIX_W-1:0] mean_s3;
  logic [PIX_W-1:0] mean_s4;
  logic [PIX_W-1:0] mean_s5;
  logic [TRK_EXP_W-1:0] luma_exp_s2;
  logic [TRK_EXP_W-1:0] mean_exp_s2;
  logic [TRK_INDEX_W-1:0] luma_index_s2;
  logic [TRK_INDEX_W-1:0] mean_index_s2;
  logic [TRK_LOG_FRAC-1:0] luma_frac;
  logic [TRK_LOG_FRAC-1:0] mean_frac;
  logic [TRK_LOG_W-1:0] luma_log_s3;
  logic [TRK_LOG_W-1:0] mean_log_s3;
  logic signed [TRK_DIFF_W-1:0] diff_s4;
  logic [TRK_STEP_W-1:0] step;
  logic [TRK_BINS-1:0] bin_hit;
  logic [TRK_BIN_W-1:0] bin_s5;
  logic [TRK_BINS-1:0] bin_hit_s5;

  // histogram
  trk_bin_t [TRK_BINS-1:0] bin_q;
  trk_bin_t [TRK_BIN_SPAN-1:0] bin_view;
  logic [TRK_COUNT_W-1:0] stable_total_q;
  logic [TRK_COUNT_W-1:0] max_count_q;
  logic [TRK_BIN_W-1:0] fullest_q;
  logic [TRK_BINS-1:0] bin_at_max;
  logic bin_takes_lead;
  logic hist_clear;

  // peak sums
  trk_state_e state_q;
  trk_bin_t [2:0] peak_q;
  trk_bin_t pair_q;
  trk_bin_t peak_sum_q;
  logic [TRK_BIN_W-1:0] below_bin;
  logic [TRK_BIN_W-1:0] above_bin;
  logic [COORD_W-1:0] init_next_q;
  logic signed [TRK_BAND_W-1:0] band_low_q;
  logic signed [TRK_BAND_W-1:0] band_high_q;
  logic [TRK_SHARE_W-1:0] share_need_q;
  logic [TRK_SHARE_W-1:0] share_have_q;
  logic majority_pass;
  logic div_start;
  logic div_done;
  logic [GAIN_W-1:0] div_quotient;
  logic in_band_q;
  logic [GAIN_W-1:0] floor_clamped_q;
  logic [GAIN_W-1:0] gain_new_q;
  logic signed [TRK_BAND_W-1:0] quotient_signed;

  assign sample_end = eng_trk_valid && (eng_trk_sample.eof || eng_trk_sample.cut);

  // configuration and cut capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_en_q <= 1'b0;
      majority_q <= '0;
      dead_q <= '0;
      clamp_lo_q <= GAIN_ONE;
      clamp_hi_q <= GAIN_ONE;
      frame_cut_q <= 1'b0;
      cut_line_q <= '0;
    end else begin
      if (eng_trk_valid && eng_trk_sample.sof) begin
        track_en_q <= eng_snap[eng_trk_sample.parity].cfg.track_en;
        majority_q <= eng_snap[eng_trk_sample.parity].cfg.track_majority;
        dead_q <= eng_snap[eng_trk_sample.parity].cfg.track_dead;
        clamp_lo_q <= eng_snap[eng_trk_sample.parity].cfg.track_clamp_lo;
        clamp_hi_q <= eng_snap[eng_trk_sample.parity].cfg.track_clamp_hi;
      end

      if (sample_end) begin
        frame_cut_q <= eng_trk_sample.cut;
        cut_line_q  <= eng_trk_sample.line;
      end
    end
  end

  // pipeline control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_s1 <= 1'b0;
      add_s2 <= 1'b0;
      add_s3 <= 1'b0;
      add_s4 <= 1'b0;
      end_s1 <= 1'b0;
      end_s2 <= 1'b0;
      end_s3 <= 1'b0;
      end_s4 <= 1'b0;
      end_s5 <= 1'b0;
      end_s6 <= 1'b0;
    end else begin
      add_s1 <= eng_trk_valid && eng_trk_sample.stable && !eng_trk_sample.cut;
      add_s2 <= add_s1;
      add_s3 <= add_s2;
      add_s4 <= add_s3;
      end_s1 <= sample_end;
      end_s2 <= end_s1;
      end_s3 <= end_s2;
      end_s4 <= end_s3;
      end_s5 <= end_s4;
      end_s6 <= end_s5;
    end
  end

  // input register
  always_ff @(posedge clk) begin
    if (eng_trk_valid) begin
      luma_s1 <= eng_trk_sample.luma;
      mean_s1 <= eng_trk_sample.mu0;
    end
  end

  // normalize
  always_ff @(posedge clk) begin
    if (add_s1) begin
      luma_s2 <= luma_s1;
      mean_s2 <= mean_s1;
      luma_exp_s2 <= leading_one(luma_s1);
      mean_exp_s2 <= leading_one(mean_s1);
      luma_index_s2 <= table_index(luma_s1, leading_one(luma_s1));
      mean_index_s2 <= table_index(mean_s1, leading_one(mean_s1));
    end
  end

  // log lookup
  egb_tracker_rom_log u_rom_luma (
      .rom_index(luma_index_s2),
      .rom_value(luma_frac)
  );

  egb_tracker_rom_log u_rom_mean (
      .rom_index(mean_index_s2),
      .rom_value(mean_frac)
  );

  always_ff @(posedge clk) begin
    if (add_s2) begin
      luma_s3 <= luma_s2;
      mean_s3 <= mean_s2;
      luma_log_s3 <= {luma_exp_s2, luma_frac};
      mean_log_s3 <= {mean_exp_s2, mean_frac};
    end
  end

  // log ratio
  always_ff @(posedge clk) begin
    if (add_s3) begin
      luma_s4 <= luma_s3;
      mean_s4 <= mean_s3;
      diff_s4 <= $signed({1'b0, luma_log_s3}) - $signed({1'b0, mean_log_s3});
    end
  end

  // bin select
  assign step = TRK_STEP_W'(diff_s4 >>> TRK_BIN_SHIFT);

  always_comb begin
    for (int bin_index = 0; bin_index < TRK_BINS; bin_index++) begin
      bin_hit[bin_index] = (step == TRK_STEP_W'(bin_index - int'(TRK_BIN_CENTER)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_s5 <= 1'b0;
      bin_hit_s5 <= '0;
    end else begin
      add_s5 <= add_s4;
      bin_hit_s5 <= add_s4 ? bin_hit : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (add_s4) begin
      luma_s5 <= luma_s4;
      mean_s5 <= mean_s4;
      bin_s5  <= TRK_BIN_W'(step + TRK_STEP_W'(TRK_BIN_CENTER));
    end
  end

  // fullest bin
  always_comb begin
    for (int bin_index = 0; bin_index < TRK_BINS; bin_index++) begin
      bin_at_max[bin_index] = (bin_q[bin_index].count == max_count_q);
    end
  end

  assign bin_takes_lead = |(bin_hit_s5 & bin_at_max);
  assign hist_clear = (state_q == TRK_COMMIT);

  // accumulate in place, so back-to-back samples of one bin need no forwarding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q <= '0;
      stable_total_q <= '0;
      max_count_q <= '0;
      fullest_q <= TRK_BIN_CENTER;
    end else if (hist_clear) begin
      bin_q <= '0;
      stable_total_q <= '0;
      max_count_q <= '0;
      fullest_q <= TRK_BIN_CENTER;
    end else begin
      for (int bin_index = 0; bin_index < TRK_BINS; bin_index++) begin
        if (bin_hit_s5[bin_index]) begin
          bin_q[bin_index].count <= bin_q[bin_index].count + 1'b1;
          bin_q[bin_index].luma_sum <= bin_q[bin_index].luma_sum + TRK_SUM_W'(luma_s5);
          bin_q[bin_index].mean_sum <= bin_q[bin_index].mean_sum + TRK_SUM_W'(mean_s5);
        end
      end

      if (add_s5) begin
        stable_total_q <= stable_total_q + 1'b1;
      end

      if (bin_takes_lead) begin
        max_count_q <= max_count_q + 1'b1;
        fullest_q   <= bin_s5;
      end
    end
  end

  // frame end sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TRK_COLLECT;
    end else begin
      unique case (state_q)
        TRK_COLLECT: begin
          if (end_s6) begin
            state_q <= TRK_SELECT;
          end
        end
        TRK_SELECT: state_q <= TRK_SUM_PAIR;
        TRK_SUM_PAIR: state_q <= TRK_SUM_ALL;
        TRK_SUM_ALL: state_q <= TRK_MAJORITY_MUL;
        TRK_MAJORITY_MUL: state_q <= TRK_MAJORITY_CMP;
        TRK_MAJORITY_CMP: begin
          if (majority_pass) begin
            state_q <= TRK_DIVIDE;
          end else begin
            state_q <= TRK_COMMIT;
          end
        end
        TRK_DIVIDE: begin
          if (div_done) begin
            state_q <= TRK_DEAD_BAND;
          end
        end
        TRK_DEAD_BAND: state_q <= TRK_CLAMP;
        TRK_CLAMP: state_q <= TRK_COMMIT;
        TRK_COMMIT: state_q <= TRK_COLLECT;
        default: state_q <= TRK_COLLECT;
      endcase
    end
  end

  // peak bins
  // every bin index reads the zero-padded view, where an end bin's missing neighbour reads as zero
  always_comb begin
    bin_view = '0;
    bin_view[TRK_BINS-1:0] = bin_q;
  end

  assign below_bin = fullest_q - 1'b1;
  assign above_bin = fullest_q + 1'b1;

  always_ff @(posedge clk) begin
    if (state_q == TRK_SELECT) begin
      peak_q[0] <= bin_view[below_bin];
      peak_q[1] <= bin_view[fullest_q];
      peak_q[2] <= bin_view[above_bin];
      // unfinished lines that missed a gain other than one wait for their initialization
      init_next_q <= ((gain_q.gain != GAIN_ONE) || (cut_line_q >= gain_q.init_line)) ? cut_line_q
          : gain_q.init_line;
    end

    if (state_q == TRK_SUM_PAIR) begin
      pair_q.count <= peak_q[0].count + peak_q[1].count;
      pair_q.luma_sum <= peak_q[0].luma_sum + peak_q[1].luma_sum;
      pair_q.mean_sum <= peak_q[0].mean_sum + peak_q[1].mean_sum;
      band_low_q <= $signed(TRK_BAND_W'(GAIN_ONE)) - $signed(TRK_BAND_W'(dead_q));
      band_high_q <= $signed(TRK_BAND_W'(GAIN_ONE)) + $signed(TRK_BAND_W'(dead_q));
    end

    if (state_q == TRK_SUM_ALL) begin
      peak_sum_q.count <= pair_q.count + peak_q[2].count;
      peak_sum_q.luma_sum <= pair_q.luma_sum + peak_q[2].luma_sum;
      peak_sum_q.mean_sum <= pair_q.mean_sum + peak_q[2].mean_sum;
    end

    if (state_q == TRK_MAJORITY_MUL) begin
      share_need_q <= TRK_SHARE_W'(majority_q) * TRK_SHARE_W'(stable_total_q);
      share_have_q <= {peak_sum_q.count, {TRK_MAJORITY_W{1'b0}}};
    end
  end

  // ratio
  assign majority_pass = track_en_q && (peak_sum_q.count != '0) && (share_have_q >= share_need_q);
  assign div_start = (state_q == TRK_MAJORITY_CMP) && majority_pass;

  egb_tracker_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .div_start(div_start),
      .div_numerator(peak_sum_q.luma_sum),
      .div_denominator(peak_sum_q.mean_sum),
      .div_done(div_done),
      .div_quotient(div_quotient)
  );

  // dead band and clamp
  assign quotient_signed = $signed(TRK_BAND_W'(div_quotient));

  always_ff @(posedge clk) begin
    if (state_q == TRK_DEAD_BAND) begin
      in_band_q <= (quotient_signed >= band_low_q) && (quotient_signed <= band_high_q);
      floor_clamped_q <= (div_quotient < clamp_lo_q) ? clamp_lo_q : div_quotient;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_new_q <= GAIN_ONE;
    end else begin
      // the loads exclude each other, and separate ifs leave synthesis no x default for neither
      if (state_q == TRK_MAJORITY_CMP) begin
        gain_new_q <= GAIN_ONE;
      end

      if (state_q == TRK_CLAMP && !in_band_q) begin
        gain_new_q <= (floor_clamped_q > clamp_hi_q) ? clamp_hi_q : floor_clamped_q;
      end
    end
  end

  // commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b1;
      gain_q.gain <= GAIN_ONE;
      gain_q.init_line <= TRK_LINE_NONE;
      gain_q.fresh_line <= TRK_LINE_NONE;
    end else begin
      if (sample_end) begin
        ready_q <= 1'b0;
      end else if (state_q == TRK_COMMIT) begin
        ready_q <= 1'b1;
      end

      if (state_q == TRK_COMMIT) begin
        gain_q.gain <= gain_new_q;
        gain_q.init_line <= frame_cut_q ? init_next_q : TRK_LINE_NONE;
        gain_q.fresh_line <= gain_q.init_line;
      end
    end
  end

  assign trk_eng_gain  = gain_q;
  assign trk_eng_ready = ready_q;
  assign trk_regs_gain = gain_q.gain;

endmodule

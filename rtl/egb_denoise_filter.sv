module egb_denoise_filter
  import egb_pkg::*;
  import egb_denoise_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             window_filter_valid,
    input  logic                             window_filter_phase,
    input  egb_denoise_job_t                 window_filter_job,
    input  logic                             window_filter_color,
    input  logic              [    Q8_W-1:0] window_filter_strength,
    input  logic              [    Q8_W-1:0] window_filter_strength_inv,
    input  logic              [THRESH_W-1:0] window_filter_thresh,
    output logic                             filter_delay_valid,
    output egb_denoise_cand_t                filter_delay_cand,
    output logic              [ COORD_W-1:0] filter_delay_x,
    output logic              [ COORD_W-1:0] filter_delay_line,
    output logic                             filter_window_busy
);

  localparam int unsigned FILTER_STAGES = 14;

  // one pixel through the filter stages
  typedef struct packed {
    logic               cut;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic               pad;
    egb_denoise_bg_t    bg;
    logic [PIX_W-1:0]   luma;
    logic [PIX_W-1:0]   chroma;
  } center_t;

  logic [FILTER_STAGES:1] valid_q;
  center_t center_q[FILTER_STAGES];
  egb_denoise_sample_t [WIN-1:0][WIN-1:0] win1_q;
  egb_denoise_sample_t [WIN-1:0][WIN-1:0] win_pick;
  logic [WIN_POS-1:0][DIFF_W-1:0] luma_diff2_q;
  logic [CHROMA_POS-1:0][DIFF_W-1:0] chroma_diff2_q;
  logic signed [DIFF_W-1:0] thresh_pos;
  logic signed [DIFF_W-1:0] thresh_neg;
  logic [WIN_POS-1:0][PIX_W-1:0] luma_value2_q;
  logic [CHROMA_POS-1:0][PIX_W-1:0] chroma_value2_q;
  logic [WIN_POS-1:0] luma_pad2_q;
  logic [CHROMA_POS-1:0] chroma_pad2_q;
  logic [WIN_POS-1:0][VALUE_SUM_W-1:0] luma_term3_q;
  logic [WIN_POS-1:0][TAP_SUM_W-1:0] luma_tap3_q;
  logic [CHROMA_POS-1:0][VALUE_SUM_W-1:0] chroma_term3_q;
  logic [CHROMA_POS-1:0][TAP_SUM_W-1:0] chroma_tap3_q;
  logic [12:0][VALUE_SUM_W-1:0] luma_term4_q;
  logic [12:0][TAP_SUM_W-1:0] luma_tap4_q;
  logic [7:0][VALUE_SUM_W-1:0] chroma_term4_q;
  logic [7:0][TAP_SUM_W-1:0] chroma_tap4_q;
  logic [6:0][VALUE_SUM_W-1:0] luma_term5_q;
  logic [6:0][TAP_SUM_W-1:0] luma_tap5_q;
  logic [3:0][VALUE_SUM_W-1:0] chroma_term5_q;
  logic [3:0][TAP_SUM_W-1:0] chroma_tap5_q;
  logic [3:0][VALUE_SUM_W-1:0] luma_term6_q;
  logic [3:0][TAP_SUM_W-1:0] luma_tap6_q;
  logic [1:0][VALUE_SUM_W-1:0] chroma_term6_q;
  logic [1:0][TAP_SUM_W-1:0] chroma_tap6_q;
  logic [1:0][VALUE_SUM_W-1:0] luma_term7_q;
  logic [1:0][TAP_SUM_W-1:0] luma_tap7_q;
  logic [VALUE_SUM_W-1:0] chroma_term7_q;
  logic [TAP_SUM_W-1:0] chroma_tap7_q;
  logic [VALUE_SUM_W-1:0] luma_sum8_q;
  logic [TAP_SUM_W-1:0] luma_taps8_q;
  logic [VALUE_SUM_W-1:0] chroma_sum8_q;
  logic [TAP_SUM_W-1:0] chroma_taps8_q;
  logic [RECIP_W-1:0] luma_recip;
  logic [RECIP_W-1:0] chroma_recip;
  logic [VALUE_SUM_W-1:0] luma_sum9_q;
  logic [RECIP_W-1:0] luma_recip9_q;
  logic [VALUE_SUM_W-1:0] chroma_sum9_q;
  logic [RECIP_W-1:0] chroma_recip9_q;
  logic [VALUE_SUM_W+RECIP_W-1:0] luma_product10_q;
  logic [VALUE_SUM_W+RECIP_W-1:0] chroma_product10_q;
  logic [FILT_W-1:0] luma_filt11_q;
  logic [FILT_W-1:0] chroma_filt11_q;
  logic [FILT_W+Q8_W-1:0] luma_own12_q;
  logic [FILT_W+Q8_W-1:0] luma_filt12_q;
  logic [FILT_W+Q8_W-1:0] chroma_own12_q;
  logic [FILT_W+Q8_W-1:0] chroma_filt12_q;
  logic [FILT_W+Q8_W:0] luma_sum13_q;
  logic [FILT_W+Q8_W:0] chroma_sum13_q;
  logic [PIX_W-1:0] luma_f14_q;
  logic [PIX_W-1:0] chroma_f14_q;

  // window of one pixel of the pair, each phase from constant indices
  always_comb begin
    for (int row = 0; row < WIN; row++) begin
      for (int col = 0; col < WIN; col++) begin
        if (window_filter_phase) begin
          win_pick[row][col] = window_filter_job.cols[2-((col+1)>>1)].rows[row][(col+1)&1];
        end else begin
          win_pick[row][col] = window_filter_job.cols[2-(col>>1)].rows[row][col&1];
        end
      end
    end
  end

  // stage 1: window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FILTER_STAGES-1:1], window_filter_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (window_filter_valid) begin
      win1_q <= win_pick;
      center_q[0].cut <= window_filter_job.cut;
      center_q[0].x <= window_filter_job.x + COORD_W'(window_filter_phase);
      center_q[0].line <= window_filter_job.line;
      center_q[0].pad <= win_pick[2][2].pad;
      center_q[0].luma <= win_pick[2][2].luma;
      center_q[0].chroma <= win_pick[2][2].chroma;
      center_q[0].bg <= window_filter_job.cols[1].bg[window_filter_phase];
    end
    for (int stage = 1; stage < FILTER_STAGES; stage++) begin
      if (valid_q[stage]) begin
        center_q[stage] <= center_q[stage-1];
      end
    end
  end

  // stage 2: differences to the center
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int row = 0; row < WIN; row++) begin
        for (int col = 0; col < WIN; col++) begin
          luma_diff2_q[row*WIN+col]  <= DIFF_W'(win1_q[row][col].luma) - DIFF_W'(win1_q[2][2].luma);
          luma_value2_q[row*WIN+col] <= win1_q[row][col].luma;
          luma_pad2_q[row*WIN+col]   <= win1_q[row][col].pad;
        end
        for (int col = 0; col < 3; col++) begin
          chroma_diff2_q[row*3+col] <= DIFF_W'(win1_q[row][2*col].chroma)
              - DIFF_W'(win1_q[2][2].chroma);
          chroma_value2_q[row*3+col] <= win1_q[row][2*col].chroma;
          chroma_pad2_q[row*3+col] <= win1_q[row][2*col].pad;
        end
      end
    end
  end

  // stage 3: threshold, weighted terms
  assign thresh_pos = $signed(DIFF_W'(window_filter_thresh));
  assign thresh_neg = -$signed(DIFF_W'(window_filter_thresh));

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int row = 0; row < WIN; row++) begin
        for (int col = 0; col < WIN; col++) begin
          if (!luma_pad2_q[row*WIN+col] && ($signed(
                  luma_diff2_q[row*WIN+col]
              ) <= thresh_pos) && ($signed(
                  luma_diff2_q[row*WIN+col]
              ) >= thresh_neg)) begin
            luma_term3_q[row*WIN+col] <= VALUE_SUM_W'(luma_value2_q[row*WIN+col]) << TAP_SHIFT[row][col];
            luma_tap3_q[row*WIN+col] <= TAP_SUM_W'(1) << TAP_SHIFT[row][col];
          end else begin
            luma_term3_q[row*WIN+col] <= '0;
            luma_tap3_q[row*WIN+col]  <= '0;
          end
        end
        for (int col = 0; col < 3; col++) begin
          if (!chroma_pad2_q[row*3+col] && ($signed(
                  chroma_diff2_q[row*3+col]
              ) <= thresh_pos) && ($signed(
                  chroma_diff2_q[row*3+col]
              ) >= thresh_neg)) begin
            chroma_term3_q[row*3+col] <= VALUE_SUM_W'(chroma_value2_q[row*3+col])
                << TAP_SHIFT[row][2*col];
            chroma_tap3_q[row*3+col] <= TAP_SUM_W'(1) << TAP_SHIFT[row][2*col];
          end else begin
            chroma_term3_q[row*3+col] <= '0;
            chroma_tap3_q[row*3+col]  <= '0;
          end
        end
      end
    end
  end

  // stages 4 to 8: sums of terms and weights
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int i = 0; i < 12; i++) begin
        luma_term4_q[i] <= luma_term3_q[2*i] + luma_term3_q[2*i+1];
        luma_tap4_q[i]  <= luma_tap3_q[2*i] + luma_tap3_q[2*i+1];
      end
      luma_term4_q[12] <= luma_term3_q[24];
      luma_tap4_q[12]  <= luma_tap3_q[24];
      for (int i = 0; i < 7; i++) begin
        chroma_term4_q[i] <= chroma_term3_q[2*i] + chroma_term3_q[2*i+1];
        chroma_tap4_q[i]  <= chroma_tap3_q[2*i] + chroma_tap3_q[2*i+1];
      end
      chroma_term4_q[7] <= chroma_term3_q[14];
      chroma_tap4_q[7]  <= chroma_tap3_q[14];
    end
    if (valid_q[4]) begin
      for (int i = 0; i < 6; i++) begin
        luma_term5_q[i] <= luma_term4_q[2*i] + luma_term4_q[2*i+1];
        luma_tap5_q[i]  <= luma_tap4_q[2*i] + luma_tap4_q[2*i+1];
      end
      luma_term5_q[6] <= luma_term4_q[12];
      luma_tap5_q[6]  <= luma_tap4_q[12];
      for (int i = 0; i < 4; i++) begin
        chroma_term5_q[i] <= chroma_term4_q[2*i] + chroma_term4_q[2*i+1];
        chroma_tap5_q[i]  <= chroma_tap4_q[2*i] + chroma_tap4_q[2*i+1];
      end
    end
    if (valid_q[5]) begin
      for (int i = 0; i < 3; i++) begin
        luma_term6_q[i] <= luma_term5_q[2*i] + luma_term5_q[2*i+1];
        luma_tap6_q[i]  <= luma_tap5_q[2*i] + luma_tap5_q[2*i+1];
      end
      luma_term6_q[3] <= luma_term5_q[6];
      luma_tap6_q[3]  <= luma_tap5_q[6];
      for (int i = 0; i < 2; i++) begin
        chroma_term6_q[i] <= chroma_term5_q[2*i] + chroma_term5_q[2*i+1];
        chroma_tap6_q[i]  <= chroma_tap5_q[2*i] + chroma_tap5_q[2*i+1];
      end
    end
    if (valid_q[6]) begin
      for (int i = 0; i < 2; i++) begin
        luma_term7_q[i] <= luma_term6_q[2*i] + luma_term6_q[2*i+1];
        luma_tap7_q[i]  <= luma_tap6_q[2*i] + luma_tap6_q[2*i+1];
      end
      chroma_term7_q <= chroma_term6_q[0] + chroma_term6_q[1];
      chroma_tap7_q  <= chroma_tap6_q[0] + chroma_tap6_q[1];
    end
    if (valid_q[7]) begin
      luma_sum8_q <= luma_term7_q[0] + luma_term7_q[1];
      luma_taps8_q <= luma_tap7_q[0] + luma_tap7_q[1];
      chroma_sum8_q <= chroma_term7_q;
      chroma_taps8_q <= chroma_tap7_q;
    end
  end

  // stage 9: reciprocal of the weight sum
  egb_denoise_rom_recip u_luma_recip (
      .rom_index(luma_taps8_q),
      .rom_value(luma_recip)
  );

  egb_denoise_rom_recip u_chroma_recip (
      .rom_index(chroma_taps8_q),
      .rom_value(chroma_recip)
  );

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      luma_sum9_q <= luma_sum8_q;
      luma_recip9_q <= luma_recip;
      chroma_sum9_q <= chroma_sum8_q;
      chroma_recip9_q <= chroma_recip;
    end
  end

  // stage 10: weighted mean
  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      luma_product10_q   <= luma_sum9_q * luma_recip9_q;
      chroma_product10_q <= chroma_sum9_q * chroma_recip9_q;
    end
  end

  // stage 11: mean rounded to Q10.2
  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      luma_filt11_q   <= FILT_W'(rne(luma_product10_q, RECIP_SHIFT));
      chroma_filt11_q <= FILT_W'(rne(chroma_product10_q, RECIP_SHIFT));
    end
  end

  // stage 12: strength products
  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      luma_own12_q  <= {center_q[10].luma, 2'b00} * window_filter_strength_inv;
      luma_filt12_q <= luma_filt11_q * window_filter_strength;
      if (window_filter_color) begin
        chroma_own12_q  <= {center_q[10].chroma, 2'b00} * window_filter_strength_inv;
        chroma_filt12_q <= chroma_filt11_q * window_filter_strength;
      end else begin
        chroma_own12_q  <= {center_q[10].chroma, 2'b00} * Q8_ONE;
        chroma_filt12_q <= '0;
      end
    end
  end

  // stage 13: sums
  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      luma_sum13_q   <= luma_own12_q + luma_filt12_q;
      chroma_sum13_q <= chroma_own12_q + chroma_filt12_q;
    end
  end

  // stage 14: spatial candidate rounded to 10 bits
  always_ff @(posedge clk) begin
    if (valid_q[13]) begin
      luma_f14_q   <= PIX_W'(rne(RNE_W'(luma_sum13_q), 10));
      chroma_f14_q <= PIX_W'(rne(RNE_W'(chroma_sum13_q), 10));
    end
  end

  assign filter_delay_valid = valid_q[FILTER_STAGES];
  assign filter_delay_x = center_q[FILTER_STAGES-1].x;
  assign filter_delay_line = center_q[FILTER_STAGES-1].line;

  always_comb begin
    filter_delay_cand = '0;
    if (center_q[FILTER_STAGES-1].cut) begin
      filter_delay_cand.pad  = 1'b1;
      filter_delay_cand.elig = 1'b1;
    end else begin
      filter_delay_cand.pad = center_q[FILTER_STAGES-1].pad;
      filter_delay_cand.elig = center_q[FILTER_STAGES-1].bg.elig && !center_q[FILTER_STAGES-1].pad;
      filter_delay_cand.b_luma = center_q[FILTER_STAGES-1].bg.luma;
      filter_delay_cand.b_chroma = center_q[FILTER_STAGES-1].bg.chroma;
      filter_delay_cand.f_luma = luma_f14_q;
      filter_delay_cand.f_chroma = chroma_f14_q;
    end
  end

  assign filter_window_busy = (valid_q[FILTER_STAGES-1:1] != '0);

endmodule

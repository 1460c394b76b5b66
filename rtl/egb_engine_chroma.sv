module egb_engine_chroma
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  egb_engine_const_t [         1:0] frame_const,
    input  logic                             top_chroma_valid_s0,
    input  logic                             top_chroma_parity_s0,
    input  logic                             top_chroma_pad_s0,
    input  logic              [  PAIR_W-1:0] top_chroma_pair_s0,
    input  logic              [ COORD_W-1:0] top_chroma_line_s0,
    input  logic              [   CMU_W-1:0] top_chroma_cb_s0,
    input  logic              [   CMU_W-1:0] top_chroma_cr_s0,
    input  logic              [   PIX_W-1:0] top_chroma_sample_cb_s0,
    input  logic              [   PIX_W-1:0] top_chroma_sample_cr_s0,
    input  logic              [  GAIN_W-1:0] top_chroma_gain_s0,
    input  logic              [ ALPHA_W-1:0] match_chroma_rate_s2,
    output logic                             chroma_top_fg_s9,
    output logic              [RES_MU_W-1:0] chroma_top_cb_result_s9,
    output logic              [RES_MU_W-1:0] chroma_top_cr_result_s9,
    output logic              [   CMU_W-1:0] chroma_top_cb_keep_s9,
    output logic              [   CMU_W-1:0] chroma_top_cr_keep_s9,
    output logic              [   CMU_W-1:0] chroma_top_cb_learn_s9,
    output logic              [   CMU_W-1:0] chroma_top_cr_learn_s9
);

  localparam int unsigned GAIN_PROD_W = COFF_W + GAIN_W;
  localparam int unsigned SCALED_W = GAIN_PROD_W - GAIN_FRAC;
  localparam int unsigned CDIFF_W = CMU_W + 1;
  localparam int unsigned CSTEP_W = ALPHA_W + CDIFF_W + 1;
  localparam int unsigned RES_SHIFT = CMU_FRAC - RES_MU_FRAC;
  localparam logic [RES_MU_W:0] RES_MU_MAX = {1'b0, {RES_MU_W{1'b1}}};
  localparam logic signed [SCALED_W-1:0] OFFSET_MIN = -$signed(SCALED_W'(CMU_ZERO));
  localparam logic signed [SCALED_W-1:0] OFFSET_MAX = $signed(SCALED_W'(CMU_MAX - CMU_ZERO));

  logic [7:0] valid_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[6:0], top_chroma_valid_s0};
    end
  end

  // stage 1: offset products and dither hash terms
  logic signed [COFF_W-1:0] cb_offset_s0;
  logic signed [COFF_W-1:0] cr_offset_s0;

  assign cb_offset_s0 = $signed({1'b0, top_chroma_cb_s0}) - $signed({1'b0, CMU_ZERO});
  assign cr_offset_s0 = $signed({1'b0, top_chroma_cr_s0}) - $signed({1'b0, CMU_ZERO});

  logic parity_s1;
  logic pad_s1;
  logic gain_one_s1;
  logic [CMU_W-1:0] cb_raw_s1;
  logic [CMU_W-1:0] cr_raw_s1;
  logic signed [GAIN_PROD_W-1:0] cb_prod_s1;
  logic signed [GAIN_PROD_W-1:0] cr_prod_s1;
  logic [PIX_W-1:0] sample_cb_s1;
  logic [PIX_W-1:0] sample_cr_s1;
  logic [31:0] hash_pair_s1;
  logic [31:0] hash_line_s1;
  logic [31:0] hash_seq_s1;

  always_ff @(posedge clk) begin
    if (top_chroma_valid_s0) begin
      parity_s1 <= top_chroma_parity_s0;
      pad_s1 <= top_chroma_pad_s0;
      gain_one_s1 <= (top_chroma_gain_s0 == GAIN_ONE);
      cb_raw_s1 <= top_chroma_cb_s0;
      cr_raw_s1 <= top_chroma_cr_s0;
      cb_prod_s1 <= GAIN_PROD_W'(cb_offset_s0) * $signed({1'b0, top_chroma_gain_s0});
      cr_prod_s1 <= GAIN_PROD_W'(cr_offset_s0) * $signed({1'b0, top_chroma_gain_s0});
      sample_cb_s1 <= top_chroma_sample_cb_s0;
      sample_cr_s1 <= top_chroma_sample_cr_s0;
      hash_pair_s1 <= {12'(top_chroma_pair_s0 * DITHER_MULT[11:0]), 20'd0};
      hash_line_s1 <= {24'(top_chroma_line_s0 * DITHER_MULT[23:0]), 8'd0};
      hash_seq_s1 <= 32'(frame_const[top_chroma_parity_s0].seq * DITHER_MULT);
    end
  end

  // stage 2: rounded offsets, partial dither sum
  logic signed [SCALED_W-1:0] cb_scaled_s1;
  logic signed [SCALED_W-1:0] cr_scaled_s1;

  always_comb begin
    logic round_up;
    cb_scaled_s1 = cb_prod_s1[GAIN_PROD_W-1:GAIN_FRAC];
    round_up = cb_prod_s1[GAIN_FRAC-1] && ((|cb_prod_s1[GAIN_FRAC-2:0]) || cb_scaled_s1[0]);
    cb_scaled_s1 = cb_scaled_s1 + SCALED_W'(round_up);
    cr_scaled_s1 = cr_prod_s1[GAIN_PROD_W-1:GAIN_FRAC];
    round_up = cr_prod_s1[GAIN_FRAC-1] && ((|cr_prod_s1[GAIN_FRAC-2:0]) || cr_scaled_s1[0]);
    cr_scaled_s1 = cr_scaled_s1 + SCALED_W'(round_up);
  end

  logic parity_s2;
  logic pad_s2;
  logic gain_one_s2;
  logic [CMU_W-1:0] cb_raw_s2;
  logic [CMU_W-1:0] cr_raw_s2;
  logic signed [SCALED_W-1:0] cb_scaled_s2;
  logic signed [SCALED_W-1:0] cr_scaled_s2;
  logic [PIX_W-1:0] sample_cb_s2;
  logic [PIX_W-1:0] sample_cr_s2;
  logic [31:0] hash_partial_s2;
  logic [31:0] hash_seq_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[0]) begin
      parity_s2 <= parity_s1;
      pad_s2 <= pad_s1;
      gain_one_s2 <= gain_one_s1;
      cb_raw_s2 <= cb_raw_s1;
      cr_raw_s2 <= cr_raw_s1;
      cb_scaled_s2 <= cb_scaled_s1;
      cr_scaled_s2 <= cr_scaled_s1;
      sample_cb_s2 <= sample_cb_s1;
      sample_cr_s2 <= sample_cr_s1;
      hash_partial_s2 <= hash_pair_s1 + hash_line_s1;
      hash_seq_s2 <= hash_seq_s1;
    end
  end

  // stage 3: rescaled means about the chroma zero, full dither sum
  logic [CMU_W-1:0] cb_sum_s2;
  logic [CMU_W-1:0] cr_sum_s2;
  logic [CMU_W-1:0] cb_mean_s2;
  logic [CMU_W-1:0] cr_mean_s2;

  // the clamp compares the offset against the range around the zero, so it runs beside the
  // add instead of after it
  assign cb_sum_s2 = CMU_W'(cb_scaled_s2) + CMU_ZERO;
  assign cr_sum_s2 = CMU_W'(cr_scaled_s2) + CMU_ZERO;

  always_comb begin
    if (gain_one_s2) begin
      cb_mean_s2 = cb_raw_s2;
    end else if (cb_scaled_s2 < OFFSET_MIN) begin
      cb_mean_s2 = '0;
    end else if (cb_scaled_s2 > OFFSET_MAX) begin
      cb_mean_s2 = CMU_MAX;
    end else begin
      cb_mean_s2 = cb_sum_s2;
    end
    if (gain_one_s2) begin
      cr_mean_s2 = cr_raw_s2;
    end else if (cr_scaled_s2 < OFFSET_MIN) begin
      cr_mean_s2 = '0;
    end else if (cr_scaled_s2 > OFFSET_MAX) begin
      cr_mean_s2 = CMU_MAX;
    end else begin
      cr_mean_s2 = cr_sum_s2;
    end
  end

  logic parity_s3;
  logic pad_s3;
  logic [CMU_W-1:0] cb_mean_s3;
  logic [CMU_W-1:0] cr_mean_s3;
  logic [PIX_W-1:0] sample_cb_s3;
  logic [PIX_W-1:0] sample_cr_s3;
  logic [DITHER_W-1:0] dither_s3;
  logic [ALPHA_W-1:0] rate_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[1]) begin
      parity_s3 <= parity_s2;
      pad_s3 <= pad_s2;
      cb_mean_s3 <= cb_mean_s2;
      cr_mean_s3 <= cr_mean_s2;
      sample_cb_s3 <= sample_cb_s2;
      sample_cr_s3 <= sample_cr_s2;
      dither_s3 <= DITHER_W'((hash_partial_s2 + hash_seq_s2) >> (32 - DITHER_W));
      rate_s3 <= match_chroma_rate_s2;
    end
  end

  // stage 4: distances and rounded result means
  logic [RES_MU_W:0] cb_round_s3;
  logic [RES_MU_W:0] cr_round_s3;

  always_comb begin
    logic [RES_MU_W:0] quotient;
    logic round_up;
    quotient = (RES_MU_W + 1)'(cb_mean_s3 >> RES_SHIFT);
    round_up = cb_mean_s3[RES_SHIFT-1] && ((|cb_mean_s3[RES_SHIFT-2:0]) || quotient[0]);
    cb_round_s3 = quotient + (RES_MU_W + 1)'(round_up);
    quotient = (RES_MU_W + 1)'(cr_mean_s3 >> RES_SHIFT);
    round_up = cr_mean_s3[RES_SHIFT-1] && ((|cr_mean_s3[RES_SHIFT-2:0]) || quotient[0]);
    cr_round_s3 = quotient + (RES_MU_W + 1)'(round_up);
  end

  logic parity_s4;
  logic pad_s4;
  logic [CMU_W-1:0] cb_mean_s4;
  logic [CMU_W-1:0] cr_mean_s4;
  logic signed [CDIFF_W-1:0] cb_diff_s4;
  logic signed [CDIFF_W-1:0] cr_diff_s4;
  logic [DITHER_W-1:0] dither_s4;
  logic [ALPHA_W-1:0] rate_s4;
  logic [RES_MU_W:0] cb_round_s4;
  logic [RES_MU_W:0] cr_round_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[2]) begin
      parity_s4 <= parity_s3;
      pad_s4 <= pad_s3;
      cb_mean_s4 <= cb_mean_s3;
      cr_mean_s4 <= cr_mean_s3;
      cb_diff_s4 <= $signed({1'b0, CMU_W'(sample_cb_s3) << CMU_FRAC}) - $signed({1'b0, cb_mean_s3});
      cr_diff_s4 <= $signed({1'b0, CMU_W'(sample_cr_s3) << CMU_FRAC}) - $signed({1'b0, cr_mean_s3});
      dither_s4 <= dither_s3;
      rate_s4 <= rate_s3;
      cb_round_s4 <= cb_round_s3;
      cr_round_s4 <= cr_round_s3;
    end
  end

  // stage 5: squares and rate products, saturated result means
  logic parity_s5;
  logic pad_s5;
  logic [CMU_W-1:0] cb_mean_s5;
  logic [CMU_W-1:0] cr_mean_s5;
  logic [CDIST2_W-1:0] cb_dist2_s5;
  logic [CDIST2_W-1:0] cr_dist2_s5;
  logic signed [CSTEP_W-1:0] cb_step_s5;
  logic signed [CSTEP_W-1:0] cr_step_s5;
  logic [DITHER_W-1:0] dither_s5;
  logic [RES_MU_W-1:0] cb_result_s5;
  logic [RES_MU_W-1:0] cr_result_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[3]) begin
      parity_s5 <= parity_s4;
      pad_s5 <= pad_s4;
      cb_mean_s5 <= cb_mean_s4;
      cr_mean_s5 <= cr_mean_s4;
      cb_dist2_s5 <= CDIST2_W'(cb_diff_s4) * CDIST2_W'(cb_diff_s4);
      cr_dist2_s5 <= CDIST2_W'(cr_diff_s4) * CDIST2_W'(cr_diff_s4);
      cb_step_s5 <= CSTEP_W'(cb_diff_s4) * $signed({1'b0, rate_s4});
      cr_step_s5 <= CSTEP_W'(cr_diff_s4) * $signed({1'b0, rate_s4});
      dither_s5 <= dither_s4;
      cb_result_s5 <= (cb_round_s4 > RES_MU_MAX) ? RES_MU_MAX[RES_MU_W-1:0]
          : cb_round_s4[RES_MU_W-1:0];
      cr_result_s5 <= (cr_round_s4 > RES_MU_MAX) ? RES_MU_MAX[RES_MU_W-1:0]
          : cr_round_s4[RES_MU_W-1:0];
    end
  end

  // stage 6: distance sum and dithered steps
  logic parity_s6;
  logic pad_s6;
  logic [CMU_W-1:0] cb_mean_s6;
  logic [CMU_W-1:0] cr_mean_s6;
  logic [CDIST2_W:0] dist2_s6;
  logic signed [CSTEP_W:0] cb_step_s6;
  logic signed [CSTEP_W:0] cr_step_s6;
  logic [RES_MU_W-1:0] cb_result_s6;
  logic [RES_MU_W-1:0] cr_result_s6;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[4]) begin
      parity_s6 <= parity_s5;
      pad_s6 <= pad_s5;
      cb_mean_s6 <= cb_mean_s5;
      cr_mean_s6 <= cr_mean_s5;
      dist2_s6 <= (CDIST2_W + 1)'(cb_dist2_s5) + (CDIST2_W + 1)'(cr_dist2_s5);
      cb_step_s6 <= (CSTEP_W + 1)'(cb_step_s5) + $signed((CSTEP_W + 1)'(dither_s5));
      cr_step_s6 <= (CSTEP_W + 1)'(cr_step_s5) + $signed((CSTEP_W + 1)'(dither_s5));
      cb_result_s6 <= cb_result_s5;
      cr_result_s6 <= cr_result_s5;
    end
  end

  // stage 7: chroma decision and stepped means
  logic signed [CSTEP_W-RATE_FRAC:0] cb_move_s6;
  logic signed [CSTEP_W-RATE_FRAC:0] cr_move_s6;

  assign cb_move_s6 = (CSTEP_W - RATE_FRAC + 1)'(cb_step_s6 >>> RATE_FRAC);
  assign cr_move_s6 = (CSTEP_W - RATE_FRAC + 1)'(cr_step_s6 >>> RATE_FRAC);

  logic fg_s7;
  logic [CMU_W-1:0] cb_mean_s7;
  logic [CMU_W-1:0] cr_mean_s7;
  logic signed [CSTEP_W-RATE_FRAC+1:0] cb_next_s7;
  logic signed [CSTEP_W-RATE_FRAC+1:0] cr_next_s7;
  logic [RES_MU_W-1:0] cb_result_s7;
  logic [RES_MU_W-1:0] cr_result_s7;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[5]) begin
      fg_s7 <= frame_const[parity_s6].color && !pad_s6
          && (dist2_s6 > ((CDIST2_W + 1)'(frame_const[parity_s6].chroma_thresh) << 8));
      cb_mean_s7 <= cb_mean_s6;
      cr_mean_s7 <= cr_mean_s6;
      cb_next_s7 <= (CSTEP_W - RATE_FRAC + 2)'(cb_move_s6) + $signed(
          (CSTEP_W - RATE_FRAC + 2)'(cb_mean_s6)
      );
      cr_next_s7 <= (CSTEP_W - RATE_FRAC + 2)'(cr_move_s6) + $signed(
          (CSTEP_W - RATE_FRAC + 2)'(cr_mean_s6)
      );
      cb_result_s7 <= cb_result_s6;
      cr_result_s7 <= cr_result_s6;
    end
  end

  // stage 8: clamp of the learned means
  logic fg_s8;
  logic [RES_MU_W-1:0] cb_result_s8;
  logic [RES_MU_W-1:0] cr_result_s8;
  logic [CMU_W-1:0] cb_keep_s8;
  logic [CMU_W-1:0] cr_keep_s8;
  logic [CMU_W-1:0] cb_learn_s8;
  logic [CMU_W-1:0] cr_learn_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[6]) begin
      fg_s8 <= fg_s7;
      cb_result_s8 <= cb_result_s7;
      cr_result_s8 <= cr_result_s7;
      cb_keep_s8 <= cb_mean_s7;
      cr_keep_s8 <= cr_mean_s7;
      if (cb_next_s7 < 0) begin
        cb_learn_s8 <= '0;
      end else if (cb_next_s7 > $signed((CSTEP_W - RATE_FRAC + 2)'(CMU_MAX))) begin
        cb_learn_s8 <= CMU_MAX;
      end else begin
        cb_learn_s8 <= cb_next_s7[CMU_W-1:0];
      end
      if (cr_next_s7 < 0) begin
        cr_learn_s8 <= '0;
      end else if (cr_next_s7 > $signed((CSTEP_W - RATE_FRAC + 2)'(CMU_MAX))) begin
        cr_learn_s8 <= CMU_MAX;
      end else begin
        cr_learn_s8 <= cr_next_s7[CMU_W-1:0];
      end
    end
  end

  // stage 9: aligned with the luma results
  always_ff @(posedge clk) begin
    if (valid_pipe_q[7]) begin
      chroma_top_fg_s9 <= fg_s8;
      chroma_top_cb_result_s9 <= cb_result_s8;
      chroma_top_cr_result_s9 <= cr_result_s8;
      chroma_top_cb_keep_s9 <= cb_keep_s8;
      chroma_top_cr_keep_s9 <= cr_keep_s8;
      chroma_top_cb_learn_s9 <= cb_learn_s8;
      chroma_top_cr_learn_s9 <= cr_learn_s8;
    end
  end

endmodule

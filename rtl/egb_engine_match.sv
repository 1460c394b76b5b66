module egb_engine_match
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  egb_engine_const_t [           1:0] frame_const,
    input  logic                               top_match_valid_s0,
    input  logic                               top_match_parity_s0,
    input  logic                               top_match_learn_s0,
    input  logic              [     PIX_W-1:0] top_match_luma_s0,
    input  egb_pix_model_t                     top_match_model_s0,
    input  logic              [   COUNT_W-1:0] top_match_count_s0,
    input  logic              [    GAIN_W-1:0] top_match_gain_s0,
    output logic              [   ALPHA_W-1:0] match_chroma_rate_s2,
    output egb_engine_comp_t  [     SLOTS-1:0] match_update_comp_s10,
    output logic                               match_update_matched_s10,
    output logic              [           1:0] match_update_slot_s10,
    output logic              [   ALPHA_W-1:0] match_update_rate_s10,
    output logic signed       [UPD_DIST_W-1:0] match_update_dist_s10,
    output logic              [ VAR_ERR_W-1:0] match_update_dist2_s10,
    output logic                               match_top_bg_s9,
    output logic                               match_top_matched_s9,
    output logic              [           1:0] match_top_slot_s9,
    output logic              [  RES_MU_W-1:0] match_top_mu_rank0_s9,
    output logic                               match_top_near_rank0_s9,
    output logic              [  RES_MU_W-1:0] match_top_mu_match_s9,
    output logic              [    CONF_W-1:0] match_top_confidence_s9,
    output logic              [     PIX_W-1:0] match_top_trk_mu0_s9,
    output logic                               match_top_w0_stable_s9
);

  localparam int unsigned GAIN_PROD_W = MU_W + GAIN_W;
  localparam int unsigned SCALED_W = GAIN_PROD_W - GAIN_FRAC;
  localparam int unsigned WPROD_W = ALPHA_W + WEIGHT_W;
  localparam int unsigned RES_SHIFT = MU_FRAC - RES_MU_FRAC;
  localparam logic [RES_MU_W:0] RES_MU_MAX = {1'b0, {RES_MU_W{1'b1}}};
  localparam logic [PIX_W:0] TRK_MU_MAX = {1'b0, PIX_MAX};

  logic [8:0] valid_pipe_q;

  // stage 1: unpack, gain products, fast-rate lookup
  logic [SLOTS-1:0][MU_W-1:0] mu_raw_s0;
  logic [SLOTS-1:0][VAR_W-1:0] var_raw_s0;
  logic [WEIGHT_W:0] weight_sum01_s0;
  logic [ALPHA_W-1:0] fast_rate_s0;

  logic parity_s1;
  logic learn_s1;
  logic [PIX_W-1:0] luma_s1;
  logic gain_one_s1;
  logic [SLOTS-1:0][MU_W-1:0] mu_raw_s1;
  logic [SLOTS-1:0][GAIN_PROD_W-1:0] mu_prod_s1;
  logic [SLOTS-1:0][VAR_W-1:0] var_s1;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s1;
  logic [WEIGHT_W:0] weight_sum01_s1;
  logic [SLOTS-1:0][THR_W-1:0] thresh_s1;
  logic [ALPHA_W-1:0] fast_rate_s1;
  logic fast_on_s1;

  assign mu_raw_s0[0] = top_match_model_s0.mu0;
  assign mu_raw_s0[1] = MU_W'(top_match_model_s0.mu1) << MU_PROMOTE;
  assign mu_raw_s0[2] = MU_W'(top_match_model_s0.mu2) << MU_PROMOTE;
  assign var_raw_s0[0] = top_match_model_s0.var0;
  assign var_raw_s0[1] = VAR_W'(top_match_model_s0.var1) << VAR_PROMOTE;
  assign var_raw_s0[2] = VAR_W'(top_match_model_s0.var2) << VAR_PROMOTE;
  assign weight_sum01_s0 = {1'b0, top_match_model_s0.w0} + {1'b0, top_match_model_s0.w1};

  egb_engine_rom_fast u_rom_fast (
      .rom_index(top_match_count_s0),
      .rom_value(fast_rate_s0)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[7:0], top_match_valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (top_match_valid_s0) begin
      parity_s1 <= top_match_parity_s0;
      learn_s1 <= top_match_learn_s0;
      luma_s1 <= top_match_luma_s0;
      gain_one_s1 <= (top_match_gain_s0 == GAIN_ONE);
      for (int slot = 0; slot < SLOTS; slot++) begin
        mu_raw_s1[slot] <= mu_raw_s0[slot];
        mu_prod_s1[slot] <= GAIN_PROD_W'(mu_raw_s0[slot]) * GAIN_PROD_W'(top_match_gain_s0);
        var_s1[slot] <= var_raw_s0[slot];
        thresh_s1[slot] <= THR_W'(frame_const[top_match_parity_s0].k2) * THR_W'(var_raw_s0[slot]);
      end
      weight_s1[0] <= top_match_model_s0.w0;
      weight_s1[1] <= top_match_model_s0.w1;
      weight_s1[2] <= weight_sum01_s0[WEIGHT_W] ? '0 : ~weight_sum01_s0[WEIGHT_W-1:0];
      weight_sum01_s1 <= weight_sum01_s0;
      fast_rate_s1 <= fast_rate_s0;
      fast_on_s1 <= (top_match_count_s0 < frame_const[top_match_parity_s0].fast_count);
    end
  end

  // stage 2: rescale rounding and overflow, rate, cumulative weight tests
  logic [SLOTS-1:0][MU_W-1:0] mu_base_s1;
  logic [SLOTS-1:0] mu_carry_s1;
  logic [SLOTS-1:0] mu_saturate_s1;

  // the overflow is taken from the quotient before rounding, so the next stage holds only the
  // increment
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SCALED_W-1:0] quotient;
      logic round_up;
      quotient = mu_prod_s1[slot][GAIN_PROD_W-1:GAIN_FRAC];
      round_up = mu_prod_s1[slot][GAIN_FRAC-1]
          && ((|mu_prod_s1[slot][GAIN_FRAC-2:0]) || quotient[0]);
      mu_base_s1[slot] = gain_one_s1 ? mu_raw_s1[slot] : quotient[MU_W-1:0];
      mu_carry_s1[slot] = !gain_one_s1 && round_up;
      mu_saturate_s1[slot] = !gain_one_s1
          && ((|quotient[SCALED_W-1:MU_W]) || ((&quotient[MU_W-1:0]) && round_up));
    end
  end

  logic parity_s2;
  logic learn_s2;
  logic [PIX_W-1:0] luma_s2;
  logic [SLOTS-1:0][MU_W-1:0] mu_base_s2;
  logic [SLOTS-1:0] mu_carry_s2;
  logic [SLOTS-1:0] mu_saturate_s2;
  logic [SLOTS-1:0][VAR_W-1:0] var_s2;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s2;
  logic [SLOTS-1:0][THR_W-1:0] thresh_s2;
  logic [SLOTS-1:0] ahead_below_s2;
  logic w0_stable_s2;
  logic [ALPHA_W-1:0] rate_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[0]) begin
      parity_s2 <= parity_s1;
      learn_s2 <= learn_s1;
      luma_s2 <= luma_s1;
      mu_base_s2 <= mu_base_s1;
      mu_carry_s2 <= mu_carry_s1;
      mu_saturate_s2 <= mu_saturate_s1;
      var_s2 <= var_s1;
      weight_s2 <= weight_s1;
      thresh_s2 <= thresh_s1;
      ahead_below_s2[0] <= (frame_const[parity_s1].bg_thresh != '0);
      ahead_below_s2[1] <= (weight_s1[0] < frame_const[parity_s1].bg_thresh);
      ahead_below_s2[2] <= (weight_sum01_s1 < {1'b0, frame_const[parity_s1].bg_thresh});
      w0_stable_s2 <= (weight_s1[0] >= frame_const[parity_s1].bg_thresh);
      rate_s2 <= (fast_on_s1 && (fast_rate_s1 > frame_const[parity_s1].alpha)) ? fast_rate_s1 : frame_const[parity_s1].alpha;
    end
  end

  assign match_chroma_rate_s2 = rate_s2;

  // stage 3: rescaled means
  logic parity_s3;
  logic learn_s3;
  logic [PIX_W-1:0] luma_s3;
  logic [SLOTS-1:0][MU_W-1:0] mu_s3;
  logic [SLOTS-1:0][VAR_W-1:0] var_s3;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s3;
  logic [SLOTS-1:0][THR_W-1:0] thresh_s3;
  logic [SLOTS-1:0] ahead_below_s3;
  logic w0_stable_s3;
  logic [ALPHA_W-1:0] rate_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[1]) begin
      parity_s3 <= parity_s2;
      learn_s3  <= learn_s2;
      luma_s3   <= luma_s2;
      for (int slot = 0; slot < SLOTS; slot++) begin
        mu_s3[slot] <= mu_saturate_s2[slot] ? MU_MAX : mu_base_s2[slot] + MU_W'(mu_carry_s2[slot]);
      end
      var_s3 <= var_s2;
      weight_s3 <= weight_s2;
      thresh_s3 <= thresh_s2;
      ahead_below_s3 <= ahead_below_s2;
      w0_stable_s3 <= w0_stable_s2;
      rate_s3 <= learn_s2 ? rate_s2 : '0;
    end
  end

  // stage 4: distances and rounded result means
  logic [SLOTS-1:0][RES_MU_W:0] mu_round_s3;
  logic [PIX_W:0] trk_round_s3;
  logic [MU_W-1:0] sample_s3;

  assign sample_s3 = MU_W'(luma_s3) << MU_FRAC;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [RES_MU_W:0] quotient;
      logic round_up;
      quotient = (RES_MU_W + 1)'(mu_s3[slot] >> RES_SHIFT);
      round_up = mu_s3[slot][RES_SHIFT-1] && ((|mu_s3[slot][RES_SHIFT-2:0]) || quotient[0]);
      mu_round_s3[slot] = quotient + (RES_MU_W + 1)'(round_up);
    end
  end

  always_comb begin
    logic [PIX_W:0] quotient;
    logic round_up;
    quotient = (PIX_W + 1)'(mu_s3[0] >> MU_FRAC);
    round_up = mu_s3[0][MU_FRAC-1] && ((|mu_s3[0][MU_FRAC-2:0]) || quotient[0]);
    trk_round_s3 = quotient + (PIX_W + 1)'(round_up);
  end

  logic parity_s4;
  logic learn_s4;
  logic [MU_W-1:0] sample_s4;
  logic [SLOTS-1:0][MU_W-1:0] mu_s4;
  logic [SLOTS-1:0][VAR_W-1:0] var_s4;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s4;
  logic [SLOTS-1:0][THR_W-1:0] thresh_s4;
  logic [SLOTS-1:0] ahead_below_s4;
  logic w0_stable_s4;
  logic [ALPHA_W-1:0] rate_s4;
  logic signed [SLOTS-1:0][DIST_W-1:0] dist_s4;
  logic [SLOTS-1:0][RES_MU_W:0] mu_round_s4;
  logic [PIX_W:0] trk_round_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[2]) begin
      parity_s4 <= parity_s3;
      learn_s4 <= learn_s3;
      sample_s4 <= sample_s3;
      mu_s4 <= mu_s3;
      var_s4 <= var_s3;
      weight_s4 <= weight_s3;
      thresh_s4 <= thresh_s3;
      ahead_below_s4 <= ahead_below_s3;
      w0_stable_s4 <= w0_stable_s3;
      rate_s4 <= rate_s3;
      for (int slot = 0; slot < SLOTS; slot++) begin
        dist_s4[slot] <= $signed({1'b0, sample_s3}) - $signed({1'b0, mu_s3[slot]});
      end
      mu_round_s4  <= mu_round_s3;
      trk_round_s4 <= trk_round_s3;
    end
  end

  // stage 5: squared distances, saturated result means
  logic learn_s5;
  logic parity_s5;
  logic [MU_W-1:0] sample_s5;
  logic [SLOTS-1:0][MU_W-1:0] mu_s5;
  logic [SLOTS-1:0][VAR_W-1:0] var_s5;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s5;
  logic [SLOTS-1:0][THR_W-1:0] thresh_s5;
  logic [SLOTS-1:0] ahead_below_s5;
  logic w0_stable_s5;
  logic [ALPHA_W-1:0] rate_s5;
  logic signed [SLOTS-1:0][DIST_W-1:0] dist_s5;
  logic [SLOTS-1:0][DIST2_W-1:0] dist2_s5;
  logic [SLOTS-1:0][RES_MU_W-1:0] mu_result_s5;
  logic [PIX_W-1:0] trk_mu0_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[3]) begin
      learn_s5 <= learn_s4;
      parity_s5 <= parity_s4;
      sample_s5 <= sample_s4;
      mu_s5 <= mu_s4;
      var_s5 <= var_s4;
      weight_s5 <= weight_s4;
      thresh_s5 <= thresh_s4;
      ahead_below_s5 <= ahead_below_s4;
      w0_stable_s5 <= w0_stable_s4;
      rate_s5 <= rate_s4;
      dist_s5 <= dist_s4;
      for (int slot = 0; slot < SLOTS; slot++) begin
        dist2_s5[slot] <= DIST2_W'($signed(dist_s4[slot])) * DIST2_W'($signed(dist_s4[slot]));
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        mu_result_s5[slot] <= (mu_round_s4[slot] > RES_MU_MAX) ? RES_MU_MAX[RES_MU_W-1:0]
            : mu_round_s4[slot][RES_MU_W-1:0];
      end
      trk_mu0_s5 <= (trk_round_s4 > TRK_MU_MAX) ? PIX_MAX : trk_round_s4[PIX_W-1:0];
    end
  end

  // stage 6: match tests, rank-0 distance limit
  logic learn_s6;
  logic parity_s6;
  logic [MU_W-1:0] sample_s6;
  logic [SLOTS-1:0][MU_W-1:0] mu_s6;
  logic [SLOTS-1:0][VAR_W-1:0] var_s6;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s6;
  logic [SLOTS-1:0] ahead_below_s6;
  logic w0_stable_s6;
  logic [ALPHA_W-1:0] rate_s6;
  logic signed [SLOTS-1:0][DIST_W-1:0] dist_s6;
  logic [SLOTS-1:0][DIST2_W-1:0] dist2_s6;
  logic [SLOTS-1:0] hit_s6;
  logic [SLOTS-1:0][RES_MU_W-1:0] mu_result_s6;
  logic [PIX_W-1:0] trk_mu0_s6;
  logic [NEAR_W-1:0] near_limit_s6;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[4]) begin
      learn_s6 <= learn_s5;
      parity_s6 <= parity_s5;
      sample_s6 <= sample_s5;
      mu_s6 <= mu_s5;
      var_s6 <= var_s5;
      weight_s6 <= weight_s5;
      ahead_below_s6 <= ahead_below_s5;
      w0_stable_s6 <= w0_stable_s5;
      rate_s6 <= rate_s5;
      dist_s6 <= dist_s5;
      dist2_s6 <= dist2_s5;
      for (int slot = 0; slot < SLOTS; slot++) begin
        hit_s6[slot] <= (weight_s5[slot] != '0)
            && (dist2_s5[slot] <= (DIST2_W'(thresh_s5[slot]) << THR_SHIFT));
      end
      mu_result_s6 <= mu_result_s5;
      trk_mu0_s6 <= trk_mu0_s5;
      near_limit_s6 <= (NEAR_W'(var_s5[0]) << 4) + (NEAR_W'(var_s5[0]) << 3) + NEAR_W'(var_s5[0]);
    end
  end

  // stage 7: first match in stored order, rounded confidence, rank-0 distance test
  logic [1:0] slot_s6;

  always_comb begin
    if (hit_s6[0]) begin
      slot_s6 = 2'd0;
    end else if (hit_s6[1]) begin
      slot_s6 = 2'd1;
    end else if (hit_s6[2]) begin
      slot_s6 = 2'd2;
    end else begin
      slot_s6 = 2'd0;
    end
  end

  logic ahead_below_m_s6;
  logic signed [UPD_DIST_W-1:0] dist_m_s6;
  logic [DIST2_W-1:0] dist2_m_s6;
  logic [WEIGHT_W-1:0] weight_m_s6;
  logic [RES_MU_W-1:0] mu_result_m_s6;

  always_comb begin
    case (slot_s6)
      2'd1: begin
        ahead_below_m_s6 = ahead_below_s6[1];
        dist_m_s6 = UPD_DIST_W'(dist_s6[1]);
        dist2_m_s6 = dist2_s6[1];
        weight_m_s6 = weight_s6[1];
        mu_result_m_s6 = mu_result_s6[1];
      end
      2'd2: begin
        ahead_below_m_s6 = ahead_below_s6[2];
        dist_m_s6 = UPD_DIST_W'(dist_s6[2]);
        dist2_m_s6 = dist2_s6[2];
        weight_m_s6 = weight_s6[2];
        mu_result_m_s6 = mu_result_s6[2];
      end
      default: begin
        ahead_below_m_s6 = ahead_below_s6[0];
        dist_m_s6 = UPD_DIST_W'(dist_s6[0]);
        dist2_m_s6 = dist2_s6[0];
        weight_m_s6 = weight_s6[0];
        mu_result_m_s6 = mu_result_s6[0];
      end
    endcase
  end

  logic [CONF_W:0] confidence_round_s6;

  always_comb begin
    logic [CONF_W:0] quotient;
    logic round_up;
    quotient = (CONF_W + 1)'(weight_m_s6 >> (WEIGHT_W - CONF_W));
    round_up = weight_m_s6[WEIGHT_W-CONF_W-1]
        && ((|weight_m_s6[WEIGHT_W-CONF_W-2:0]) || quotient[0]);
    confidence_round_s6 = quotient + (CONF_W + 1)'(round_up);
  end

  logic learn_s7;
  logic parity_s7;
  logic [MU_W-1:0] sample_s7;
  logic [SLOTS-1:0][MU_W-1:0] mu_s7;
  logic [SLOTS-1:0][VAR_W-1:0] var_s7;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s7;
  logic [SLOTS-1:0][WEIGHT_W-1:0] operand_s7;
  logic w0_stable_s7;
  logic [ALPHA_W-1:0] rate_s7;
  logic matched_s7;
  logic [1:0] slot_s7;
  logic bg_s7;
  logic signed [UPD_DIST_W-1:0] dist_m_s7;
  logic [DIST2_W-1:0] dist2_m_s7;
  logic [CONF_W:0] confidence_round_s7;
  logic [RES_MU_W-1:0] mu_rank0_s7;
  logic [RES_MU_W-1:0] mu_match_s7;
  logic [PIX_W-1:0] trk_mu0_s7;
  logic near_s7;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[5]) begin
      learn_s7 <= learn_s6;
      parity_s7 <= parity_s6;
      sample_s7 <= sample_s6;
      mu_s7 <= mu_s6;
      var_s7 <= var_s6;
      weight_s7 <= weight_s6;
      for (int slot = 0; slot < SLOTS; slot++) begin
        operand_s7[slot] <= ((|hit_s6) && (slot_s6 == 2'(slot))) ? ~weight_s6[slot] : weight_s6[slot];
      end
      w0_stable_s7 <= w0_stable_s6;
      rate_s7 <= rate_s6;
      matched_s7 <= |hit_s6;
      slot_s7 <= slot_s6;
      bg_s7 <= (|hit_s6) && ahead_below_m_s6;
      dist_m_s7 <= dist_m_s6;
      dist2_m_s7 <= dist2_m_s6;
      confidence_round_s7 <= confidence_round_s6;
      mu_rank0_s7 <= mu_result_s6[0];
      mu_match_s7 <= mu_result_m_s6;
      trk_mu0_s7 <= trk_mu0_s6;
      near_s7 <= (dist2_s6[0] <= (DIST2_W'(near_limit_s6) << NEAR_SHIFT));
    end
  end

  // stage 8: weight products, narrowed squared distance, saturated confidence
  logic [DIST2_W-VAR_ERR_SHIFT:0] dist2_narrow_s7;

  always_comb begin
    logic round_up;
    dist2_narrow_s7 = (DIST2_W - VAR_ERR_SHIFT + 1)'(dist2_m_s7 >> VAR_ERR_SHIFT);
    round_up = dist2_m_s7[VAR_ERR_SHIFT-1]
        && ((|dist2_m_s7[VAR_ERR_SHIFT-2:0]) || dist2_narrow_s7[0]);
    dist2_narrow_s7 = dist2_narrow_s7 + (DIST2_W - VAR_ERR_SHIFT + 1)'(round_up);
  end

  logic learn_s8;
  logic parity_s8;
  logic [MU_W-1:0] sample_s8;
  logic [SLOTS-1:0][MU_W-1:0] mu_s8;
  logic [SLOTS-1:0][VAR_W-1:0] var_s8;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s8;
  logic [SLOTS-1:0][WPROD_W-1:0] weight_prod_s8;
  logic w0_stable_s8;
  logic [ALPHA_W-1:0] rate_s8;
  logic matched_s8;
  logic [1:0] slot_s8;
  logic bg_s8;
  logic signed [UPD_DIST_W-1:0] dist_m_s8;
  logic [VAR_ERR_W-1:0] dist2_m_s8;
  logic [CONF_W-1:0] confidence_s8;
  logic [RES_MU_W-1:0] mu_rank0_s8;
  logic [RES_MU_W-1:0] mu_match_s8;
  logic [PIX_W-1:0] trk_mu0_s8;
  logic near_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[6]) begin
      learn_s8 <= learn_s7;
      parity_s8 <= parity_s7;
      sample_s8 <= sample_s7;
      mu_s8 <= mu_s7;
      var_s8 <= var_s7;
      weight_s8 <= weight_s7;
      for (int slot = 0; slot < SLOTS; slot++) begin
        weight_prod_s8[slot] <= WPROD_W'(rate_s7) * WPROD_W'(operand_s7[slot]);
      end
      w0_stable_s8 <= w0_stable_s7;
      rate_s8 <= rate_s7;
      matched_s8 <= matched_s7;
      slot_s8 <= slot_s7;
      bg_s8 <= bg_s7;
      dist_m_s8 <= dist_m_s7;
      dist2_m_s8 <= VAR_ERR_W'(dist2_narrow_s7);
      if (!matched_s7) begin
        confidence_s8 <= '0;
      end else if (confidence_round_s7[CONF_W]) begin
        confidence_s8 <= '1;
      end else begin
        confidence_s8 <= confidence_round_s7[CONF_W-1:0];
      end
      mu_rank0_s8 <= mu_rank0_s7;
      mu_match_s8 <= matched_s7 ? mu_match_s7 : mu_rank0_s7;
      trk_mu0_s8  <= trk_mu0_s7;
      near_s8     <= near_s7;
    end
  end

  // stage 9: rounded weight steps
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_step_s8;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [WEIGHT_W-1:0] step;
      logic round_up;
      step = weight_prod_s8[slot][WPROD_W-1:RATE_FRAC];
      round_up = weight_prod_s8[slot][RATE_FRAC-1]
          && ((|weight_prod_s8[slot][RATE_FRAC-2:0]) || step[0]);
      weight_step_s8[slot] = step + WEIGHT_W'(round_up);
    end
  end

  logic learn_s9;
  logic parity_s9;
  logic [MU_W-1:0] sample_s9;
  logic [SLOTS-1:0][MU_W-1:0] mu_s9;
  logic [SLOTS-1:0][VAR_W-1:0] var_s9;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_s9;
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_step_s9;
  logic [ALPHA_W-1:0] rate_s9;
  logic matched_s9;
  logic [1:0] slot_s9;
  logic signed [UPD_DIST_W-1:0] dist_m_s9;
  logic [VAR_ERR_W-1:0] dist2_m_s9;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[7]) begin
      learn_s9 <= learn_s8;
      parity_s9 <= parity_s8;
      sample_s9 <= sample_s8;
      mu_s9 <= mu_s8;
      var_s9 <= var_s8;
      weight_s9 <= weight_s8;
      weight_step_s9 <= weight_step_s8;
      rate_s9 <= rate_s8;
      matched_s9 <= matched_s8;
      slot_s9 <= slot_s8;
      dist_m_s9 <= dist_m_s8;
      dist2_m_s9 <= dist2_m_s8;
      match_top_bg_s9 <= bg_s8;
      match_top_mu_rank0_s9 <= mu_rank0_s8;
      match_top_mu_match_s9 <= mu_match_s8;
      match_top_confidence_s9 <= confidence_s8;
      match_top_trk_mu0_s9 <= trk_mu0_s8;
      match_top_w0_stable_s9 <= w0_stable_s8;
      match_top_near_rank0_s9 <= near_s8;
    end
  end

  assign match_top_matched_s9 = matched_s9;
  assign match_top_slot_s9 = slot_s9;

  // stage 10: updated weights and replacement
  logic [SLOTS-1:0][WEIGHT_W-1:0] weight_new_s9;
  logic replace_s9;

  assign replace_s9 = learn_s9 && !matched_s9;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (matched_s9 && (slot_s9 == 2'(slot))) begin
        weight_new_s9[slot] = weight_s9[slot] + weight_step_s9[slot];
      end else begin
        weight_new_s9[slot] = weight_s9[slot] - weight_step_s9[slot];
      end
    end
    if (replace_s9) begin
      weight_new_s9[2] = (frame_const[parity_s9].init_weight == '0) ? WEIGHT_W'(1) : frame_const[parity_s9].init_weight;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe_q[8]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        match_update_comp_s10[slot].weight <= weight_new_s9[slot];
        match_update_comp_s10[slot].mu <= mu_s9[slot];
        match_update_comp_s10[slot].variance <= var_s9[slot];
      end
      if (replace_s9) begin
        match_update_comp_s10[2].mu <= sample_s9;
        match_update_comp_s10[2].variance <= frame_const[parity_s9].var_init;
      end
      match_update_matched_s10 <= matched_s9;
      match_update_slot_s10 <= slot_s9;
      match_update_rate_s10 <= rate_s9;
      match_update_dist_s10 <= dist_m_s9;
      match_update_dist2_s10 <= dist2_m_s9;
    end
  end

endmodule

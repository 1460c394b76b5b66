module egb_engine_update
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  egb_engine_const_t [           1:0] frame_const,
    input  logic                               top_update_valid_s8,
    input  logic                               top_update_parity_s8,
    input  egb_engine_comp_t  [     SLOTS-1:0] match_update_comp_s8,
    input  logic                               match_update_matched_s8,
    input  logic              [           1:0] match_update_slot_s8,
    input  logic              [   ALPHA_W-1:0] match_update_rate_s8,
    input  logic signed       [UPD_DIST_W-1:0] match_update_dist_s8,
    input  logic              [ VAR_ERR_W-1:0] match_update_dist2_s8,
    output egb_engine_comp_t  [     SLOTS-1:0] update_sort_comp_s18
);

  localparam int unsigned NORM_W = $clog2(WSUM_W);
  localparam int unsigned RATE_PROD_W = ALPHA_W + RECIP_W;
  localparam int unsigned RHO_RAW_W = RATE_PROD_W + 4;
  localparam int unsigned CORR_IN_W = WEIGHT_W + WDIFF_W;
  localparam int unsigned SPLIT_W = 18;
  localparam int unsigned CORR_PROD_W = CORR_IN_W + RECIP_W;
  localparam int unsigned CORR_W = WDIFF_W + 1;
  localparam int unsigned SVAR_W = VAR_ERR_W + 1;
  localparam int unsigned MU_PROD_W = RHO_W + UPD_DIST_W;
  localparam int unsigned VAR_PROD_W = RHO_W + SVAR_W;
  localparam int unsigned VNEXT_W = SVAR_W + 1;
  localparam logic [RHO_W-1:0] RHO_ONE = RHO_W'(1) << RHO_FRAC;

  logic [8:0] valid_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[7:0], top_update_valid_s8};
    end
  end

  // stage 9: weight sum, matched weight, variance error
  logic [WEIGHT_W-1:0] weight_m_s8;
  logic [VAR_W-1:0] var_m_s8;

  always_comb begin
    case (match_update_slot_s8)
      2'd1: begin
        weight_m_s8 = match_update_comp_s8[1].weight;
        var_m_s8 = match_update_comp_s8[1].variance;
      end
      2'd2: begin
        weight_m_s8 = match_update_comp_s8[2].weight;
        var_m_s8 = match_update_comp_s8[2].variance;
      end
      default: begin
        weight_m_s8 = match_update_comp_s8[0].weight;
        var_m_s8 = match_update_comp_s8[0].variance;
      end
    endcase
  end

  logic parity_s9;
  egb_engine_comp_t [SLOTS-1:0] comp_s9;
  logic matched_s9;
  logic [1:0] slot_s9;
  logic [ALPHA_W-1:0] rate_s9;
  logic signed [UPD_DIST_W-1:0] dist_s9;
  logic signed [SVAR_W-1:0] var_err_s9;
  logic [WSUM_W-1:0] weight_sum_s9;
  logic [WEIGHT_W-1:0] weight_m_s9;

  always_ff @(posedge clk) begin
    if (top_update_valid_s8) begin
      parity_s9 <= top_update_parity_s8;
      comp_s9 <= match_update_comp_s8;
      matched_s9 <= match_update_matched_s8;
      slot_s9 <= match_update_slot_s8;
      rate_s9 <= match_update_rate_s8;
      dist_s9 <= match_update_dist_s8;
      var_err_s9 <= $signed({1'b0, match_update_dist2_s8}) - $signed({1'b0, VAR_ERR_W'(var_m_s8)});
      weight_sum_s9 <= WSUM_W'(match_update_comp_s8[0].weight)
          + WSUM_W'(match_update_comp_s8[1].weight) + WSUM_W'(match_update_comp_s8[2].weight);
      weight_m_s9 <= weight_m_s8;
    end
  end

  // stage 10: normalization for the reciprocal table
  logic [NORM_W-1:0] weight_msb_s9;
  logic [RECIP_INDEX_W-1:0] weight_index_s9;
  logic [NORM_W-1:0] sum_msb_s9;
  logic [RECIP_INDEX_W-1:0] sum_index_s9;

  always_comb begin
    weight_msb_s9 = '0;
    for (int bit_index = 0; bit_index < WEIGHT_W; bit_index++) begin
      if (weight_m_s9[bit_index]) begin
        weight_msb_s9 = NORM_W'(bit_index);
      end
    end
    weight_index_s9 = RECIP_INDEX_W'(((WSUM_W + RECIP_INDEX_W)'(weight_m_s9) << RECIP_INDEX_W)
                                     >> weight_msb_s9);
    sum_msb_s9 = '0;
    for (int bit_index = 0; bit_index < WSUM_W; bit_index++) begin
      if (weight_sum_s9[bit_index]) begin
        sum_msb_s9 = NORM_W'(bit_index);
      end
    end
    sum_index_s9 = RECIP_INDEX_W'(((WSUM_W + RECIP_INDEX_W)'(weight_sum_s9) << RECIP_INDEX_W)
                                  >> sum_msb_s9);
  end

  logic parity_s10;
  egb_engine_comp_t [SLOTS-1:0] comp_s10;
  logic matched_s10;
  logic [1:0] slot_s10;
  logic [ALPHA_W-1:0] rate_s10;
  logic signed [UPD_DIST_W-1:0] dist_s10;
  logic signed [SVAR_W-1:0] var_err_s10;
  logic signed [WDIFF_W-1:0] weight_diff_s10;
  logic [NORM_W-1:0] weight_msb_s10;
  logic [RECIP_INDEX_W-1:0] weight_index_s10;
  logic [NORM_W-1:0] sum_msb_s10;
  logic [RECIP_INDEX_W-1:0] sum_index_s10;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[0]) begin
      parity_s10 <= parity_s9;
      comp_s10 <= comp_s9;
      matched_s10 <= matched_s9;
      slot_s10 <= slot_s9;
      rate_s10 <= rate_s9;
      dist_s10 <= dist_s9;
      var_err_s10 <= var_err_s9;
      weight_diff_s10 <= $signed({2'b00, WEIGHT_ONE}) - $signed({1'b0, weight_sum_s9});
      weight_msb_s10 <= weight_msb_s9;
      weight_index_s10 <= weight_index_s9;
      sum_msb_s10 <= sum_msb_s9;
      sum_index_s10 <= sum_index_s9;
    end
  end

  // stage 11: table reads and weight-by-deficit products
  logic [RECIP_W-1:0] weight_recip_s10;
  logic [RECIP_W-1:0] sum_recip_s10;

  egb_engine_rom_recip u_rom_weight (
      .rom_index(weight_index_s10),
      .rom_value(weight_recip_s10)
  );

  egb_engine_rom_recip u_rom_sum (
      .rom_index(sum_index_s10),
      .rom_value(sum_recip_s10)
  );

  logic parity_s11;
  egb_engine_comp_t [SLOTS-1:0] comp_s11;
  logic matched_s11;
  logic [1:0] slot_s11;
  logic [ALPHA_W-1:0] rate_s11;
  logic signed [UPD_DIST_W-1:0] dist_s11;
  logic signed [SVAR_W-1:0] var_err_s11;
  logic [NORM_W-1:0] weight_msb_s11;
  logic [NORM_W-1:0] sum_msb_s11;
  logic [RECIP_W-1:0] weight_recip_s11;
  logic [RECIP_W-1:0] sum_recip_s11;
  logic signed [1:0][CORR_IN_W-1:0] deficit_s11;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[1]) begin
      parity_s11 <= parity_s10;
      comp_s11 <= comp_s10;
      matched_s11 <= matched_s10;
      slot_s11 <= slot_s10;
      rate_s11 <= rate_s10;
      dist_s11 <= dist_s10;
      var_err_s11 <= var_err_s10;
      weight_msb_s11 <= weight_msb_s10;
      sum_msb_s11 <= sum_msb_s10;
      weight_recip_s11 <= weight_recip_s10;
      sum_recip_s11 <= sum_recip_s10;
      for (int slot = 0; slot < 2; slot++) begin
        deficit_s11[slot] <= $signed(CORR_IN_W'(comp_s10[slot].weight)) *
            CORR_IN_W'(weight_diff_s10);
      end
    end
  end

  // stage 12: rate product and split correction products
  logic parity_s12;
  egb_engine_comp_t [SLOTS-1:0] comp_s12;
  logic matched_s12;
  logic [1:0] slot_s12;
  logic signed [UPD_DIST_W-1:0] dist_s12;
  logic signed [SVAR_W-1:0] var_err_s12;
  logic [NORM_W-1:0] weight_msb_s12;
  logic [NORM_W-1:0] sum_msb_s12;
  logic [RATE_PROD_W-1:0] rate_prod_s12;
  logic [1:0][SPLIT_W+RECIP_W-1:0] corr_low_s12;
  logic signed [1:0][CORR_PROD_W-SPLIT_W-1:0] corr_high_s12;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[2]) begin
      parity_s12 <= parity_s11;
      comp_s12 <= comp_s11;
      matched_s12 <= matched_s11;
      slot_s12 <= slot_s11;
      dist_s12 <= dist_s11;
      var_err_s12 <= var_err_s11;
      weight_msb_s12 <= weight_msb_s11;
      sum_msb_s12 <= sum_msb_s11;
      rate_prod_s12 <= RATE_PROD_W'(rate_s11) * RATE_PROD_W'(weight_recip_s11);
      for (int slot = 0; slot < 2; slot++) begin
        corr_low_s12[slot] <= (SPLIT_W + RECIP_W)'(deficit_s11[slot][SPLIT_W-1:0])
            * (SPLIT_W + RECIP_W)'(sum_recip_s11);
        corr_high_s12[slot] <= (CORR_PROD_W - SPLIT_W)'($signed(
            deficit_s11[slot][CORR_IN_W-1:SPLIT_W]
        )) * $signed(
            {1'b0, sum_recip_s11}
        );
      end
    end
  end

  // stage 13: rate shift and correction sum
  logic [RHO_RAW_W-1:0] rho_raw_s12;

  always_comb begin
    logic [RHO_RAW_W-1:0] widened;
    logic [RHO_RAW_W-1:0] below;
    logic half;
    logic sticky;
    widened = RHO_RAW_W'(rate_prod_s12) << 4;
    rho_raw_s12 = widened >> weight_msb_s12;
    below = widened & ((RHO_RAW_W'(1) << weight_msb_s12) - RHO_RAW_W'(1));
    half = (weight_msb_s12 != '0) && |(RHO_RAW_W'(1) & (widened >> (weight_msb_s12 - NORM_W'(1))));
    sticky = (weight_msb_s12 > NORM_W'(1))
        && |(below & ((RHO_RAW_W'(1) << (weight_msb_s12 - NORM_W'(1))) - RHO_RAW_W'(1)));
    if (half && (sticky || rho_raw_s12[0])) begin
      rho_raw_s12 = rho_raw_s12 + RHO_RAW_W'(1);
    end
  end

  logic parity_s13;
  egb_engine_comp_t [SLOTS-1:0] comp_s13;
  logic matched_s13;
  logic [1:0] slot_s13;
  logic signed [UPD_DIST_W-1:0] dist_s13;
  logic signed [SVAR_W-1:0] var_err_s13;
  logic [NORM_W-1:0] sum_msb_s13;
  logic [RHO_RAW_W-1:0] rho_raw_s13;
  logic signed [1:0][CORR_PROD_W-1:0] corr_prod_s13;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[3]) begin
      parity_s13 <= parity_s12;
      comp_s13 <= comp_s12;
      matched_s13 <= matched_s12;
      slot_s13 <= slot_s12;
      dist_s13 <= dist_s12;
      var_err_s13 <= var_err_s12;
      sum_msb_s13 <= sum_msb_s12;
      rho_raw_s13 <= rho_raw_s12;
      for (int slot = 0; slot < 2; slot++) begin
        corr_prod_s13[slot] <= (CORR_PROD_W'($signed(corr_high_s12[slot])) <<< SPLIT_W) +
            $signed(CORR_PROD_W'(corr_low_s12[slot]));
      end
    end
  end

  // stage 14: rate clamp and rounded corrections
  logic signed [1:0][CORR_W-1:0] corr_s13;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic signed [CORR_PROD_W-1:0] value;
      logic signed [CORR_PROD_W-1:0] quotient;
      logic [CORR_PROD_W-1:0] below;
      logic [5:0] shift;
      logic half;
      logic sticky;
      value = $signed(corr_prod_s13[slot]);
      shift = 6'(RATE_FRAC) + 6'(sum_msb_s13);
      quotient = value >>> shift;
      below = value & ((CORR_PROD_W'(1) << shift) - CORR_PROD_W'(1));
      half = below[shift-6'd1];
      sticky = |(below & ((CORR_PROD_W'(1) << (shift - 6'd1)) - CORR_PROD_W'(1)));
      if (half && (sticky || quotient[0])) begin
        quotient = quotient + CORR_PROD_W'(1);
      end
      corr_s13[slot] = CORR_W'(quotient);
    end
  end

  logic parity_s14;
  egb_engine_comp_t [SLOTS-1:0] comp_s14;
  logic matched_s14;
  logic [1:0] slot_s14;
  logic signed [UPD_DIST_W-1:0] dist_s14;
  logic signed [SVAR_W-1:0] var_err_s14;
  logic [RHO_W-1:0] rho_s14;
  logic signed [1:0][CORR_W-1:0] corr_s14;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[4]) begin
      parity_s14 <= parity_s13;
      comp_s14 <= comp_s13;
      matched_s14 <= matched_s13;
      slot_s14 <= slot_s13;
      dist_s14 <= dist_s13;
      var_err_s14 <= var_err_s13;
      rho_s14 <= (rho_raw_s13 > RHO_RAW_W'(RHO_ONE)) ? RHO_ONE : rho_raw_s13[RHO_W-1:0];
      corr_s14 <= corr_s13;
    end
  end

  // stage 15: update products and corrected weights
  logic parity_s15;
  egb_engine_comp_t [SLOTS-1:0] comp_s15;
  logic matched_s15;
  logic [1:0] slot_s15;
  logic signed [MU_PROD_W-1:0] mu_prod_s15;
  logic signed [VAR_PROD_W-1:0] var_prod_s15;
  logic signed [1:0][CORR_W:0] weight_s15;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[5]) begin
      parity_s15 <= parity_s14;
      comp_s15 <= comp_s14;
      matched_s15 <= matched_s14;
      slot_s15 <= slot_s14;
      mu_prod_s15 <= $signed(MU_PROD_W'(rho_s14)) * MU_PROD_W'(dist_s14);
      var_prod_s15 <= $signed(VAR_PROD_W'(rho_s14)) * VAR_PROD_W'(var_err_s14);
      for (int slot = 0; slot < 2; slot++) begin
        weight_s15[slot] <= $signed((CORR_W + 1)'(comp_s14[slot].weight)) +
            (CORR_W + 1)'($signed(corr_s14[slot]));
      end
    end
  end

  // stage 16: mean and variance steps, weight clamp
  logic signed [MU_W+1:0] mu_next_s15;
  logic signed [VNEXT_W-1:0] var_next_s15;
  logic [1:0][WEIGHT_W-1:0] weight_clamped_s15;

  logic [MU_W-1:0] mu_m_s15;
  logic [VAR_W-1:0] var_m_s15;

  always_comb begin
    case (slot_s15)
      2'd1: begin
        mu_m_s15  = comp_s15[1].mu;
        var_m_s15 = comp_s15[1].variance;
      end
      2'd2: begin
        mu_m_s15  = comp_s15[2].mu;
        var_m_s15 = comp_s15[2].variance;
      end
      default: begin
        mu_m_s15  = comp_s15[0].mu;
        var_m_s15 = comp_s15[0].variance;
      end
    endcase
  end

  always_comb begin
    logic signed [ MU_PROD_W-RHO_FRAC-1:0] mu_step;
    logic signed [VAR_PROD_W-RHO_FRAC-1:0] var_step;
    mu_step = mu_prod_s15[MU_PROD_W-1:RHO_FRAC];
    if (mu_prod_s15[RHO_FRAC-1] && ((|mu_prod_s15[RHO_FRAC-2:0]) || mu_step[0])) begin
      mu_step = mu_step + 1'b1;
    end
    var_step = var_prod_s15[VAR_PROD_W-1:RHO_FRAC];
    if (var_prod_s15[RHO_FRAC-1] && ((|var_prod_s15[RHO_FRAC-2:0]) || var_step[0])) begin
      var_step = var_step + 1'b1;
    end
    mu_next_s15  = $signed({2'b00, mu_m_s15}) + (MU_W + 2)'(mu_step);
    var_next_s15 = $signed(VNEXT_W'(var_m_s15)) + VNEXT_W'(var_step);
    for (int slot = 0; slot < 2; slot++) begin
      if ($signed(weight_s15[slot]) < 0) begin
        weight_clamped_s15[slot] = '0;
      end else if ($signed(weight_s15[slot]) > $signed((CORR_W + 1)'(WEIGHT_ONE))) begin
        weight_clamped_s15[slot] = WEIGHT_ONE;
      end else begin
        weight_clamped_s15[slot] = weight_s15[slot][WEIGHT_W-1:0];
      end
    end
  end

  logic parity_s16;
  egb_engine_comp_t [SLOTS-1:0] comp_s16;
  logic matched_s16;
  logic [1:0] slot_s16;
  logic signed [MU_W+1:0] mu_next_s16;
  logic signed [VNEXT_W-1:0] var_next_s16;
  logic [1:0][WEIGHT_W-1:0] weight_s16;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[6]) begin
      parity_s16 <= parity_s15;
      comp_s16 <= comp_s15;
      matched_s16 <= matched_s15;
      slot_s16 <= slot_s15;
      mu_next_s16 <= mu_next_s15;
      var_next_s16 <= var_next_s15;
      weight_s16 <= weight_clamped_s15;
    end
  end

  // stage 17: mean clamp, variance ceiling, slot 1 weight limit
  logic [SLOTS-1:0][VNEXT_W-1:0] var_all_s16;
  logic [VAR_W-1:0] var_ceil_s16;

  assign var_ceil_s16 = frame_const[parity_s16].var_ceil;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      var_all_s16[slot] = VNEXT_W'(comp_s16[slot].variance);
    end
    if (matched_s16) begin
      var_all_s16[slot_s16] = var_next_s16[VNEXT_W-1] ? '0 : var_next_s16;
    end
  end

  logic parity_s17;
  logic [SLOTS-1:0][MU_W-1:0] mu_s17;
  logic [SLOTS-1:0][VAR_W-1:0] var_s17;
  logic [1:0][WEIGHT_W-1:0] weight_s17;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[7]) begin
      parity_s17 <= parity_s16;
      for (int slot = 0; slot < SLOTS; slot++) begin
        mu_s17[slot] <= comp_s16[slot].mu;
        if (var_all_s16[slot] > VNEXT_W'(var_ceil_s16)) begin
          var_s17[slot] <= var_ceil_s16;
        end else begin
          var_s17[slot] <= var_all_s16[slot][VAR_W-1:0];
        end
      end
      if (matched_s16) begin
        if (mu_next_s16 < 0) begin
          mu_s17[slot_s16] <= '0;
        end else if (mu_next_s16 > $signed({2'b00, MU_MAX})) begin
          mu_s17[slot_s16] <= MU_MAX;
        end else begin
          mu_s17[slot_s16] <= mu_next_s16[MU_W-1:0];
        end
      end
      weight_s17[0] <= weight_s16[0];
      weight_s17[1] <= (weight_s16[1] > ~weight_s16[0]) ? ~weight_s16[0] : weight_s16[1];
    end
  end

  // stage 18: variance floor, implied weight
  logic [VAR_W-1:0] var_floor_s17;

  assign var_floor_s17 = frame_const[parity_s17].var_floor;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[8]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        update_sort_comp_s18[slot].mu <= mu_s17[slot];
        if (var_s17[slot] < var_floor_s17) begin
          update_sort_comp_s18[slot].variance <= var_floor_s17;
        end else begin
          update_sort_comp_s18[slot].variance <= var_s17[slot];
        end
      end
      update_sort_comp_s18[0].weight <= weight_s17[0];
      update_sort_comp_s18[1].weight <= weight_s17[1];
      update_sort_comp_s18[2].weight <= ~weight_s17[0] - weight_s17[1];
    end
  end

endmodule

module egb_engine_update
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  egb_engine_const_t [           1:0] frame_const,
    input  logic                               top_update_valid_s10,
    input  logic                               top_update_parity_s10,
    input  egb_engine_comp_t  [     SLOTS-1:0] match_update_comp_s10,
    input  logic                               match_update_matched_s10,
    input  logic              [           1:0] match_update_slot_s10,
    input  logic              [   ALPHA_W-1:0] match_update_rate_s10,
    input  logic signed       [UPD_DIST_W-1:0] match_update_dist_s10,
    input  logic              [ VAR_ERR_W-1:0] match_update_dist2_s10,
    output egb_engine_comp_t  [     SLOTS-1:0] update_sort_comp_s21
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

  logic [9:0] valid_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[8:0], top_update_valid_s10};
    end
  end

  // stage 11: partial weight sum, matched weight, variance error
  logic [WEIGHT_W-1:0] weight_m_s10;
  logic [VAR_W-1:0] var_m_s10;

  always_comb begin
    case (match_update_slot_s10)
      2'd1: begin
        weight_m_s10 = match_update_comp_s10[1].weight;
        var_m_s10 = match_update_comp_s10[1].variance;
      end
      2'd2: begin
        weight_m_s10 = match_update_comp_s10[2].weight;
        var_m_s10 = match_update_comp_s10[2].variance;
      end
      default: begin
        weight_m_s10 = match_update_comp_s10[0].weight;
        var_m_s10 = match_update_comp_s10[0].variance;
      end
    endcase
  end

  logic parity_s11;
  egb_engine_comp_t [SLOTS-1:0] comp_s11;
  logic matched_s11;
  logic [1:0] slot_s11;
  logic [ALPHA_W-1:0] rate_s11;
  logic signed [UPD_DIST_W-1:0] dist_s11;
  logic signed [SVAR_W-1:0] var_err_s11;
  logic [WSUM_W-1:0] weight_sum01_s11;
  logic [WEIGHT_W-1:0] weight_m_s11;

  always_ff @(posedge clk) begin
    if (top_update_valid_s10) begin
      parity_s11 <= top_update_parity_s10;
      comp_s11 <= match_update_comp_s10;
      matched_s11 <= match_update_matched_s10;
      slot_s11 <= match_update_slot_s10;
      rate_s11 <= match_update_rate_s10;
      dist_s11 <= match_update_dist_s10;
      var_err_s11 <= $signed(
          {1'b0, match_update_dist2_s10}
      ) - $signed(
          {1'b0, VAR_ERR_W'(var_m_s10)}
      );
      weight_sum01_s11 <= WSUM_W'(match_update_comp_s10[0].weight)
          + WSUM_W'(match_update_comp_s10[1].weight);
      weight_m_s11 <= weight_m_s10;
    end
  end

  // stage 12: weight sum, normalization of the matched weight
  logic [NORM_W-1:0] weight_msb_s11;
  logic [RECIP_INDEX_W-1:0] weight_index_s11;

  always_comb begin
    weight_msb_s11 = '0;
    for (int bit_index = 0; bit_index < WEIGHT_W; bit_index++) begin
      if (weight_m_s11[bit_index]) begin
        weight_msb_s11 = NORM_W'(bit_index);
      end
    end
    weight_index_s11 = RECIP_INDEX_W'(((WSUM_W + RECIP_INDEX_W)'(weight_m_s11) << RECIP_INDEX_W)
                                      >> weight_msb_s11);
  end

  logic parity_s12;
  egb_engine_comp_t [SLOTS-1:0] comp_s12;
  logic matched_s12;
  logic [1:0] slot_s12;
  logic [ALPHA_W-1:0] rate_s12;
  logic signed [UPD_DIST_W-1:0] dist_s12;
  logic signed [SVAR_W-1:0] var_err_s12;
  logic [WSUM_W-1:0] weight_sum_s12;
  logic [NORM_W-1:0] weight_msb_s12;
  logic [RECIP_INDEX_W-1:0] weight_index_s12;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[0]) begin
      parity_s12 <= parity_s11;
      comp_s12 <= comp_s11;
      matched_s12 <= matched_s11;
      slot_s12 <= slot_s11;
      rate_s12 <= rate_s11;
      dist_s12 <= dist_s11;
      var_err_s12 <= var_err_s11;
      weight_sum_s12 <= weight_sum01_s11 + WSUM_W'(comp_s11[2].weight);
      weight_msb_s12 <= weight_msb_s11;
      weight_index_s12 <= weight_index_s11;
    end
  end

  // stage 13: normalization of the sum, deficit, matched weight reciprocal
  logic [NORM_W-1:0] sum_msb_s12;
  logic [RECIP_INDEX_W-1:0] sum_index_s12;
  logic [RECIP_W-1:0] weight_recip_s12;

  always_comb begin
    sum_msb_s12 = '0;
    for (int bit_index = 0; bit_index < WSUM_W; bit_index++) begin
      if (weight_sum_s12[bit_index]) begin
        sum_msb_s12 = NORM_W'(bit_index);
      end
    end
    sum_index_s12 = RECIP_INDEX_W'(((WSUM_W + RECIP_INDEX_W)'(weight_sum_s12) << RECIP_INDEX_W)
                                   >> sum_msb_s12);
  end

  egb_engine_rom_recip u_rom_weight (
      .rom_index(weight_index_s12),
      .rom_value(weight_recip_s12)
  );

  logic parity_s13;
  egb_engine_comp_t [SLOTS-1:0] comp_s13;
  logic matched_s13;
  logic [1:0] slot_s13;
  logic [ALPHA_W-1:0] rate_s13;
  logic signed [UPD_DIST_W-1:0] dist_s13;
  logic signed [SVAR_W-1:0] var_err_s13;
  logic signed [WDIFF_W-1:0] weight_diff_s13;
  logic [NORM_W-1:0] weight_msb_s13;
  logic [RECIP_W-1:0] weight_recip_s13;
  logic [NORM_W-1:0] sum_msb_s13;
  logic [RECIP_INDEX_W-1:0] sum_index_s13;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[1]) begin
      parity_s13 <= parity_s12;
      comp_s13 <= comp_s12;
      matched_s13 <= matched_s12;
      slot_s13 <= slot_s12;
      rate_s13 <= rate_s12;
      dist_s13 <= dist_s12;
      var_err_s13 <= var_err_s12;
      weight_diff_s13 <= $signed({2'b00, WEIGHT_ONE}) - $signed({1'b0, weight_sum_s12});
      weight_msb_s13 <= weight_msb_s12;
      weight_recip_s13 <= weight_recip_s12;
      sum_msb_s13 <= sum_msb_s12;
      sum_index_s13 <= sum_index_s12;
    end
  end

  // stage 14: rate product, sum reciprocal, weight-by-deficit products
  logic [RECIP_W-1:0] sum_recip_s13;

  egb_engine_rom_recip u_rom_sum (
      .rom_index(sum_index_s13),
      .rom_value(sum_recip_s13)
  );

  logic parity_s14;
  egb_engine_comp_t [SLOTS-1:0] comp_s14;
  logic matched_s14;
  logic [1:0] slot_s14;
  logic signed [UPD_DIST_W-1:0] dist_s14;
  logic signed [SVAR_W-1:0] var_err_s14;
  logic [NORM_W-1:0] weight_msb_s14;
  logic [NORM_W-1:0] sum_msb_s14;
  logic [RATE_PROD_W-1:0] rate_prod_s14;
  logic [RECIP_W-1:0] sum_recip_s14;
  logic signed [1:0][CORR_IN_W-1:0] deficit_s14;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[2]) begin
      parity_s14 <= parity_s13;
      comp_s14 <= comp_s13;
      matched_s14 <= matched_s13;
      slot_s14 <= slot_s13;
      dist_s14 <= dist_s13;
      var_err_s14 <= var_err_s13;
      weight_msb_s14 <= weight_msb_s13;
      sum_msb_s14 <= sum_msb_s13;
      rate_prod_s14 <= RATE_PROD_W'(rate_s13) * RATE_PROD_W'(weight_recip_s13);
      sum_recip_s14 <= sum_recip_s13;
      for (int slot = 0; slot < 2; slot++) begin
        deficit_s14[slot] <= $signed(CORR_IN_W'(comp_s13[slot].weight)) *
            CORR_IN_W'(weight_diff_s13);
      end
    end
  end

  // stage 15: rate shift, split correction products
  logic [RHO_W-1:0] rho_base_s14;
  logic rho_carry_s14;
  logic rho_over_s14;

  // the rounding and overflow masks are decoded from the leading-one position, so the shift
  // has no add behind it and the increment waits for the next stage
  always_comb begin
    logic [RHO_RAW_W-1:0] widened;
    logic [RHO_RAW_W-1:0] half_mask;
    logic [RHO_RAW_W-1:0] sticky_mask;
    logic [RHO_RAW_W-1:0] over_mask;
    for (int bit_index = 0; bit_index < RHO_RAW_W; bit_index++) begin
      half_mask[bit_index]   = (bit_index + 1 == int'(weight_msb_s14));
      sticky_mask[bit_index] = (bit_index + 1 < int'(weight_msb_s14));
      over_mask[bit_index]   = (bit_index >= RHO_FRAC + int'(weight_msb_s14));
    end
    widened = RHO_RAW_W'(rate_prod_s14) << 4;
    rho_base_s14 = RHO_W'(widened >> weight_msb_s14);
    rho_carry_s14 = (|(widened & half_mask)) && ((|(widened & sticky_mask)) || rho_base_s14[0]);
    rho_over_s14 = |(widened & over_mask);
  end

  logic parity_s15;
  egb_engine_comp_t [SLOTS-1:0] comp_s15;
  logic matched_s15;
  logic [1:0] slot_s15;
  logic signed [UPD_DIST_W-1:0] dist_s15;
  logic signed [SVAR_W-1:0] var_err_s15;
  logic [NORM_W-1:0] sum_msb_s15;
  logic [RHO_W-1:0] rho_base_s15;
  logic rho_carry_s15;
  logic rho_over_s15;
  logic [1:0][SPLIT_W+RECIP_W-1:0] corr_low_s15;
  logic signed [1:0][CORR_PROD_W-SPLIT_W-1:0] corr_high_s15;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[3]) begin
      parity_s15 <= parity_s14;
      comp_s15 <= comp_s14;
      matched_s15 <= matched_s14;
      slot_s15 <= slot_s14;
      dist_s15 <= dist_s14;
      var_err_s15 <= var_err_s14;
      sum_msb_s15 <= sum_msb_s14;
      rho_base_s15 <= rho_base_s14;
      rho_carry_s15 <= rho_carry_s14;
      rho_over_s15 <= rho_over_s14;
      for (int slot = 0; slot < 2; slot++) begin
        corr_low_s15[slot] <= (SPLIT_W + RECIP_W)'(deficit_s14[slot][SPLIT_W-1:0])
            * (SPLIT_W + RECIP_W)'(sum_recip_s14);
        corr_high_s15[slot] <= (CORR_PROD_W - SPLIT_W)'($signed(
            deficit_s14[slot][CORR_IN_W-1:SPLIT_W]
        )) * $signed(
            {1'b0, sum_recip_s14}
        );
      end
    end
  end

  // stage 16: rounded and clamped rate, correction sum
  logic parity_s16;
  egb_engine_comp_t [SLOTS-1:0] comp_s16;
  logic matched_s16;
  logic [1:0] slot_s16;
  logic signed [UPD_DIST_W-1:0] dist_s16;
  logic signed [SVAR_W-1:0] var_err_s16;
  logic [NORM_W-1:0] sum_msb_s16;
  logic [RHO_W-1:0] rho_s16;
  logic signed [1:0][CORR_PROD_W-1:0] corr_prod_s16;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[4]) begin
      parity_s16 <= parity_s15;
      comp_s16 <= comp_s15;
      matched_s16 <= matched_s15;
      slot_s16 <= slot_s15;
      dist_s16 <= dist_s15;
      var_err_s16 <= var_err_s15;
      sum_msb_s16 <= sum_msb_s15;
      rho_s16 <= rho_over_s15 ? RHO_ONE : rho_base_s15 + RHO_W'(rho_carry_s15);
      for (int slot = 0; slot < 2; slot++) begin
        corr_prod_s16[slot] <= (CORR_PROD_W'($signed(corr_high_s15[slot])) <<< SPLIT_W) +
            $signed(CORR_PROD_W'(corr_low_s15[slot]));
      end
    end
  end

  // stage 17: update products, shifted corrections and their rounding
  logic signed [1:0][CORR_W-1:0] corr_s16;
  logic [1:0] corr_carry_s16;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      logic signed [CORR_PROD_W-1:0] value;
      logic [CORR_PROD_W-1:0] half_mask;
      logic [CORR_PROD_W-1:0] sticky_mask;
      for (int bit_index = 0; bit_index < CORR_PROD_W; bit_index++) begin
        half_mask[bit_index]   = (bit_index + 1 == RATE_FRAC + int'(sum_msb_s16));
        sticky_mask[bit_index] = (bit_index + 1 < RATE_FRAC + int'(sum_msb_s16));
      end
      value = $signed(corr_prod_s16[slot]);
      corr_s16[slot] = CORR_W'((value >>> RATE_FRAC) >>> sum_msb_s16);
      corr_carry_s16[slot] = (|(value & half_mask))
          && ((|(value & sticky_mask)) || corr_s16[slot][0]);
    end
  end

  logic parity_s17;
  egb_engine_comp_t [SLOTS-1:0] comp_s17;
  logic matched_s17;
  logic [1:0] slot_s17;
  logic signed [MU_PROD_W-1:0] mu_prod_s17;
  logic signed [VAR_PROD_W-1:0] var_prod_s17;
  logic signed [1:0][CORR_W-1:0] corr_s17;
  logic [1:0] corr_carry_s17;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[5]) begin
      parity_s17 <= parity_s16;
      comp_s17 <= comp_s16;
      matched_s17 <= matched_s16;
      slot_s17 <= slot_s16;
      mu_prod_s17 <= $signed(MU_PROD_W'(rho_s16)) * MU_PROD_W'(dist_s16);
      var_prod_s17 <= $signed(VAR_PROD_W'(rho_s16)) * VAR_PROD_W'(var_err_s16);
      corr_s17 <= corr_s16;
      corr_carry_s17 <= corr_carry_s16;
    end
  end

  // stage 18: rounded mean and variance steps, corrected weights
  logic signed [MU_PROD_W-RHO_FRAC-1:0] mu_step_s17;
  logic signed [VAR_PROD_W-RHO_FRAC-1:0] var_step_s17;
  logic [MU_W-1:0] mu_m_s17;
  logic [VAR_W-1:0] var_m_s17;

  always_comb begin
    mu_step_s17 = mu_prod_s17[MU_PROD_W-1:RHO_FRAC];
    if (mu_prod_s17[RHO_FRAC-1] && ((|mu_prod_s17[RHO_FRAC-2:0]) || mu_step_s17[0])) begin
      mu_step_s17 = mu_step_s17 + 1'b1;
    end
    var_step_s17 = var_prod_s17[VAR_PROD_W-1:RHO_FRAC];
    if (var_prod_s17[RHO_FRAC-1] && ((|var_prod_s17[RHO_FRAC-2:0]) || var_step_s17[0])) begin
      var_step_s17 = var_step_s17 + 1'b1;
    end
  end

  always_comb begin
    case (slot_s17)
      2'd1: begin
        mu_m_s17  = comp_s17[1].mu;
        var_m_s17 = comp_s17[1].variance;
      end
      2'd2: begin
        mu_m_s17  = comp_s17[2].mu;
        var_m_s17 = comp_s17[2].variance;
      end
      default: begin
        mu_m_s17  = comp_s17[0].mu;
        var_m_s17 = comp_s17[0].variance;
      end
    endcase
  end

  // the rounding bit of each correction enters as the carry of the weight add
  logic [1:0][CORR_W+1:0] weight_sum_s17;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      weight_sum_s17[slot] = {(CORR_W + 1)'(comp_s17[slot].weight), 1'b1} +
          {(CORR_W + 1)'($signed(corr_s17[slot])), corr_carry_s17[slot]};
    end
  end

  logic parity_s18;
  egb_engine_comp_t [SLOTS-1:0] comp_s18;
  logic matched_s18;
  logic [1:0] slot_s18;
  logic signed [MU_PROD_W-RHO_FRAC-1:0] mu_step_s18;
  logic signed [VAR_PROD_W-RHO_FRAC-1:0] var_step_s18;
  logic [MU_W-1:0] mu_m_s18;
  logic [VAR_W-1:0] var_m_s18;
  logic signed [1:0][CORR_W:0] weight_s18;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[6]) begin
      parity_s18 <= parity_s17;
      comp_s18 <= comp_s17;
      matched_s18 <= matched_s17;
      slot_s18 <= slot_s17;
      mu_step_s18 <= mu_step_s17;
      var_step_s18 <= var_step_s17;
      mu_m_s18 <= mu_m_s17;
      var_m_s18 <= var_m_s17;
      for (int slot = 0; slot < 2; slot++) begin
        weight_s18[slot] <= weight_sum_s17[slot][CORR_W+1:1];
      end
    end
  end

  // stage 19: stepped mean and variance, weight clamp
  logic [1:0][WEIGHT_W-1:0] weight_clamped_s18;

  always_comb begin
    for (int slot = 0; slot < 2; slot++) begin
      if ($signed(weight_s18[slot]) < 0) begin
        weight_clamped_s18[slot] = '0;
      end else if ($signed(weight_s18[slot]) > $signed((CORR_W + 1)'(WEIGHT_ONE))) begin
        weight_clamped_s18[slot] = WEIGHT_ONE;
      end else begin
        weight_clamped_s18[slot] = weight_s18[slot][WEIGHT_W-1:0];
      end
    end
  end

  logic parity_s19;
  egb_engine_comp_t [SLOTS-1:0] comp_s19;
  logic matched_s19;
  logic [1:0] slot_s19;
  logic signed [MU_W+1:0] mu_next_s19;
  logic signed [VNEXT_W-1:0] var_next_s19;
  logic [1:0][WEIGHT_W-1:0] weight_s19;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[7]) begin
      parity_s19 <= parity_s18;
      comp_s19 <= comp_s18;
      matched_s19 <= matched_s18;
      slot_s19 <= slot_s18;
      mu_next_s19 <= $signed({2'b00, mu_m_s18}) + (MU_W + 2)'(mu_step_s18);
      var_next_s19 <= $signed(VNEXT_W'(var_m_s18)) + VNEXT_W'(var_step_s18);
      weight_s19 <= weight_clamped_s18;
    end
  end

  // stage 20: mean clamp, variance ceiling, slot 1 weight limit
  logic [SLOTS-1:0][VNEXT_W-1:0] var_all_s19;
  logic [VAR_W-1:0] var_ceil_s19;

  assign var_ceil_s19 = frame_const[parity_s19].var_ceil;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      var_all_s19[slot] = VNEXT_W'(comp_s19[slot].variance);
    end
    if (matched_s19) begin
      var_all_s19[slot_s19] = var_next_s19[VNEXT_W-1] ? '0 : var_next_s19;
    end
  end

  logic parity_s20;
  logic [SLOTS-1:0][MU_W-1:0] mu_s20;
  logic [SLOTS-1:0][VAR_W-1:0] var_s20;
  logic [1:0][WEIGHT_W-1:0] weight_s20;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[8]) begin
      parity_s20 <= parity_s19;
      for (int slot = 0; slot < SLOTS; slot++) begin
        mu_s20[slot] <= comp_s19[slot].mu;
        if (var_all_s19[slot] > VNEXT_W'(var_ceil_s19)) begin
          var_s20[slot] <= var_ceil_s19;
        end else begin
          var_s20[slot] <= var_all_s19[slot][VAR_W-1:0];
        end
      end
      if (matched_s19) begin
        if (mu_next_s19 < 0) begin
          mu_s20[slot_s19] <= '0;
        end else if (mu_next_s19 > $signed({2'b00, MU_MAX})) begin
          mu_s20[slot_s19] <= MU_MAX;
        end else begin
          mu_s20[slot_s19] <= mu_next_s19[MU_W-1:0];
        end
      end
      weight_s20[0] <= weight_s19[0];
      weight_s20[1] <= (weight_s19[1] > ~weight_s19[0]) ? ~weight_s19[0] : weight_s19[1];
    end
  end

  // stage 21: variance floor, implied weight
  logic [VAR_W-1:0] var_floor_s20;

  assign var_floor_s20 = frame_const[parity_s20].var_floor;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[9]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        update_sort_comp_s21[slot].mu <= mu_s20[slot];
        if (var_s20[slot] < var_floor_s20) begin
          update_sort_comp_s21[slot].variance <= var_floor_s20;
        end else begin
          update_sort_comp_s21[slot].variance <= var_s20[slot];
        end
      end
      update_sort_comp_s21[0].weight <= weight_s20[0];
      update_sort_comp_s21[1].weight <= weight_s20[1];
      update_sort_comp_s21[2].weight <= ~weight_s20[0] - weight_s20[1];
    end
  end

endmodule

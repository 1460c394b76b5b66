module egb_hdr_merge
  import egb_pkg::*;
  import egb_hdr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ctrl_merge_valid,
    input  egb_hdr_pair_t                        ctrl_merge_pair,
    input  egb_hdr_cfg_t  [1:0]                  ctrl_merge_cfg,
    output logic                                 merge_ctrl_valid,
    output logic          [1:0][AXIS_DATA_W-1:0] merge_ctrl_data
);

  localparam int unsigned SCALED_W = PIX_W + HDR_RATIO_W + 1;
  localparam int unsigned KNEE_DIFF_W = PIX_W + 1;
  localparam int unsigned WEIGHT_RAW_W = KNEE_DIFF_W + HDR_SLOPE_W + 1;
  localparam int unsigned GAP_W = SCALED_W + 1;
  localparam int unsigned BLEND_W = GAP_W + HDR_WEIGHT_W + 1;
  localparam int unsigned BLEND_FRAC = 14;
  localparam int unsigned LONG_SHIFT = 20;
  localparam int unsigned LUMA_SPLIT = 12;
  localparam int unsigned LUMA_HALF_W = HDR_LUMA_W + LUMA_SPLIT;
  localparam int unsigned LUMA_PROD_W = HDR_LUMA_W + HDR_KNOT_W;
  localparam int unsigned LUMA_FRAC = 22;
  localparam int unsigned LUMA_ROUND_W = LUMA_PROD_W - LUMA_FRAC;
  localparam int unsigned GAIN_SUM_W = HDR_KNOT_W + 1;
  localparam int unsigned CHROMA_SPLIT = 13;
  localparam int unsigned CHROMA_LOW_W = HDR_CHROMA_W + CHROMA_SPLIT + 1;
  localparam int unsigned CHROMA_HIGH_W = HDR_CHROMA_W + GAIN_SUM_W - CHROMA_SPLIT + 1;
  localparam int unsigned CHROMA_PROD_W = HDR_CHROMA_W + GAIN_SUM_W + 1;
  localparam int unsigned CHROMA_FRAC = 23;
  localparam int unsigned CHROMA_ROUND_W = CHROMA_PROD_W - CHROMA_FRAC;
  localparam logic signed [CHROMA_ROUND_W-1:0] CHROMA_OFFSET = CHROMA_ROUND_W'(CHROMA_ZERO);

  // fields that ride the whole pipeline
  typedef struct packed {
    logic                      pass;
    logic                      lone;
    logic                      cfg_sel;
    logic [1:0][HDR_PIX_W-1:0] short_pix;
  } egb_hdr_side_t;

  // a chroma code less 512 is the code with its top bit inverted
  function automatic logic signed [PIX_W-1:0] chroma_offset(input logic [PIX_W-1:0] code);
    return $signed({~code[PIX_W-1], code[PIX_W-2:0]});
  endfunction

  logic [HDR_MERGE_STAGES:1] valid_q;
  egb_hdr_side_t [HDR_MERGE_STAGES-1:1] side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[HDR_MERGE_STAGES-1:1], ctrl_merge_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (ctrl_merge_valid) begin
      side_q[1].pass <= ctrl_merge_pair.pass;
      side_q[1].lone <= ctrl_merge_pair.lone;
      side_q[1].cfg_sel <= ctrl_merge_pair.cfg_sel;
      side_q[1].short_pix <= ctrl_merge_pair.short_pix;
    end
    for (int stage = 2; stage < HDR_MERGE_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  // stage 1: settings of the selected copy, long pixels
  logic [HDR_RATIO_W-1:0] ratio_s1;
  logic [PIX_W-1:0] knee_s1;
  logic [HDR_SLOPE_W-1:0] slope_s1;
  logic [HDR_GHOST_W-1:0] ghost_s1;
  logic [1:0] has_long_s1;
  logic [1:0][HDR_PIX_W-1:0] long_pix_s1;

  // a missing long pixel is zeroed, so that its value cannot reach the result
  always_ff @(posedge clk) begin
    if (ctrl_merge_valid) begin
      ratio_s1 <= ctrl_merge_cfg[ctrl_merge_pair.cfg_sel].ratio;
      knee_s1 <= ctrl_merge_cfg[ctrl_merge_pair.cfg_sel].knee;
      slope_s1 <= ctrl_merge_cfg[ctrl_merge_pair.cfg_sel].slope;
      ghost_s1 <= ctrl_merge_cfg[ctrl_merge_pair.cfg_sel].ghost;
      has_long_s1 <= ctrl_merge_pair.has_long;
      for (int pixel = 0; pixel < 2; pixel++) begin
        if (ctrl_merge_pair.has_long[pixel]) begin
          long_pix_s1[pixel] <= ctrl_merge_pair.long_pix[pixel];
        end else begin
          long_pix_s1[pixel] <= '0;
        end
      end
    end
  end

  // stage 2: scaled short pixels, long luma above the knee
  logic [HDR_SLOPE_W-1:0] slope_s2;
  logic [HDR_GHOST_W-1:0] ghost_s2;
  logic [1:0] has_long_s2;
  logic [1:0][PIX_W-1:0] long_luma_s2;
  logic signed [1:0][PIX_W-1:0] long_chroma_s2;
  logic signed [1:0][SCALED_W-1:0] luma_scaled_s2;
  logic signed [1:0][SCALED_W-1:0] chroma_scaled_s2;
  logic signed [1:0][KNEE_DIFF_W-1:0] knee_diff_s2;

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      slope_s2 <= slope_s1;
      ghost_s2 <= ghost_s1;
      has_long_s2 <= has_long_s1;
      for (int pixel = 0; pixel < 2; pixel++) begin
        long_luma_s2[pixel] <= long_pix_s1[pixel][PIX_W-1:0];
        long_chroma_s2[pixel] <= chroma_offset(long_pix_s1[pixel][HDR_PIX_W-1:PIX_W]);
        luma_scaled_s2[pixel] <= $signed(
            SCALED_W'(side_q[1].short_pix[pixel][PIX_W-1:0]) * SCALED_W'(ratio_s1)
        );
        chroma_scaled_s2[pixel] <= SCALED_W'(chroma_offset(
            side_q[1].short_pix[pixel][HDR_PIX_W-1:PIX_W]
        )) * $signed(
            {1'b0, ratio_s1}
        );
        knee_diff_s2[pixel] <= $signed(
            {1'b0, long_pix_s1[pixel][PIX_W-1:0]}
        ) - $signed(
            {1'b0, knee_s1}
        );
      end
    end
  end

  // stage 3: raw weights, gaps between scaled short and long
  logic [HDR_GHOST_W-1:0] ghost_s3;
  logic [1:0] has_long_s3;
  logic [1:0][PIX_W-1:0] long_luma_s3;
  logic signed [1:0][PIX_W-1:0] long_chroma_s3;
  logic signed [1:0][WEIGHT_RAW_W-1:0] weight_raw_s3;
  logic signed [1:0][GAP_W-1:0] luma_gap_s3;
  logic signed [1:0][GAP_W-1:0] chroma_gap_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      ghost_s3 <= ghost_s2;
      has_long_s3 <= has_long_s2;
      long_luma_s3 <= long_luma_s2;
      long_chroma_s3 <= long_chroma_s2;
      for (int pixel = 0; pixel < 2; pixel++) begin
        weight_raw_s3[pixel] <= WEIGHT_RAW_W'($signed(
            knee_diff_s2[pixel]
        )) * $signed(
            {1'b0, slope_s2}
        );
        luma_gap_s3[pixel] <= GAP_W'($signed(
            luma_scaled_s2[pixel]
        )) - $signed(
            GAP_W'({long_luma_s2[pixel], 8'd0})
        );
        chroma_gap_s3[pixel] <= GAP_W'($signed(
            chroma_scaled_s2[pixel]
        )) - (GAP_W'($signed(
            long_chroma_s2[pixel]
        )) <<< 8);
      end
    end
  end

  // stage 4: clamped weights and the ghost rule
  logic [1:0][HDR_WEIGHT_W-1:0] weight_s3;

  always_comb begin
    logic signed [GAP_W-1:0] threshold;
    threshold = $signed(GAP_W'({ghost_s3, 8'd0}));
    for (int pixel = 0; pixel < 2; pixel++) begin
      if (!has_long_s3[pixel]) begin
        weight_s3[pixel] = HDR_WEIGHT_ONE;
      end else if ($signed(weight_raw_s3[pixel]) <= 0) begin
        weight_s3[pixel] = '0;
      end else if ($signed(weight_raw_s3[pixel]) >= $signed(WEIGHT_RAW_W'(HDR_WEIGHT_ONE))) begin
        weight_s3[pixel] = HDR_WEIGHT_ONE;
      end else if (($signed(
              luma_gap_s3[pixel]
          ) > threshold) || ($signed(
              luma_gap_s3[pixel]
          ) < -threshold)) begin
        weight_s3[pixel] = HDR_WEIGHT_ONE;
      end else begin
        weight_s3[pixel] = weight_raw_s3[pixel][HDR_WEIGHT_W-1:0];
      end
    end
  end

  logic [1:0][PIX_W-1:0] long_luma_s4;
  logic signed [1:0][PIX_W-1:0] long_chroma_s4;
  logic [1:0][HDR_WEIGHT_W-1:0] weight_s4;
  logic signed [1:0][GAP_W-1:0] luma_gap_s4;
  logic signed [1:0][GAP_W-1:0] chroma_gap_s4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      long_luma_s4 <= long_luma_s3;
      long_chroma_s4 <= long_chroma_s3;
      weight_s4 <= weight_s3;
      luma_gap_s4 <= luma_gap_s3;
      chroma_gap_s4 <= chroma_gap_s3;
    end
  end

  // stage 5: pair weight, luma blend products
  logic [1:0][PIX_W-1:0] long_luma_s5;
  logic signed [1:0][PIX_W-1:0] long_chroma_s5;
  logic [HDR_WEIGHT_W-1:0] pair_weight_s5;
  logic signed [1:0][GAP_W-1:0] chroma_gap_s5;
  logic signed [1:0][BLEND_W-1:0] luma_blend_s5;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      long_luma_s5   <= long_luma_s4;
      long_chroma_s5 <= long_chroma_s4;
      if (side_q[4].lone || (weight_s4[0] >= weight_s4[1])) begin
        pair_weight_s5 <= weight_s4[0];
      end else begin
        pair_weight_s5 <= weight_s4[1];
      end
      chroma_gap_s5 <= chroma_gap_s4;
      for (int pixel = 0; pixel < 2; pixel++) begin
        luma_blend_s5[pixel] <= BLEND_W'($signed(luma_gap_s4[pixel])) *
            $signed({1'b0, weight_s4[pixel]});
      end
    end
  end

  // stage 6: chroma blend products, luma sums
  logic signed [1:0][  PIX_W-1:0] long_chroma_s6;
  logic signed [1:0][BLEND_W-1:0] chroma_blend_s6;
  logic signed [1:0][BLEND_W-1:0] luma_sum_s6;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      long_chroma_s6 <= long_chroma_s5;
      for (int pixel = 0; pixel < 2; pixel++) begin
        chroma_blend_s6[pixel] <= BLEND_W'($signed(
            chroma_gap_s5[pixel]
        )) * $signed(
            {1'b0, pair_weight_s5}
        );
        luma_sum_s6[pixel] <= $signed(
            BLEND_W'({long_luma_s5[pixel], LONG_SHIFT'(0)})
        ) + $signed(
            luma_blend_s5[pixel]
        );
      end
    end
  end

  // stage 7: merged luma, chroma sums
  logic [1:0][HDR_LUMA_W-1:0] luma_floor_s6;
  logic [1:0] luma_carry_s6;

  always_comb begin
    for (int pixel = 0; pixel < 2; pixel++) begin
      luma_floor_s6[pixel] = luma_sum_s6[pixel][BLEND_FRAC+HDR_LUMA_W-1:BLEND_FRAC];
      luma_carry_s6[pixel] = luma_sum_s6[pixel][BLEND_FRAC-1]
          && ((|luma_sum_s6[pixel][BLEND_FRAC-2:0]) || luma_floor_s6[pixel][0]);
    end
  end

  logic [1:0][HDR_LUMA_W-1:0] merged_luma_s7;
  logic signed [1:0][BLEND_W-1:0] chroma_sum_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        merged_luma_s7[pixel] <= luma_floor_s6[pixel] + HDR_LUMA_W'(luma_carry_s6[pixel]);
        chroma_sum_s7[pixel] <= (BLEND_W'($signed(
            long_chroma_s6[pixel]
        )) <<< LONG_SHIFT) + $signed(
            chroma_blend_s6[pixel]
        );
      end
    end
  end

  // stage 8: merged chroma
  logic signed [1:0][HDR_CHROMA_W-1:0] chroma_floor_s7;
  logic [1:0] chroma_carry_s7;

  always_comb begin
    for (int pixel = 0; pixel < 2; pixel++) begin
      chroma_floor_s7[pixel] = chroma_sum_s7[pixel][BLEND_FRAC+HDR_CHROMA_W-1:BLEND_FRAC];
      chroma_carry_s7[pixel] = chroma_sum_s7[pixel][BLEND_FRAC-1]
          && ((|chroma_sum_s7[pixel][BLEND_FRAC-2:0]) || chroma_floor_s7[pixel][0]);
    end
  end

  logic signed [1:0][HDR_CHROMA_W-1:0] merged_chroma_s8;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        merged_chroma_s8[pixel] <= $signed(chroma_floor_s7[pixel]) +
            $signed({{(HDR_CHROMA_W - 1) {1'b0}}, chroma_carry_s7[pixel]});
      end
    end
  end

  // stages 8 to 14: tone curve gains
  logic [HDR_KNOTS-1:0][HDR_KNOT_W-1:0] knots_s8;
  logic [1:0][HDR_KNOT_W-1:0] curve_merge_gain_s14;

  assign knots_s8 = ctrl_merge_cfg[side_q[8].cfg_sel].curve;

  for (genvar pixel = 0; pixel < 2; pixel++) begin : g_curve
    egb_hdr_curve u_curve (
        .clk                 (clk),
        .rst_n               (rst_n),
        .merge_curve_valid_s7(valid_q[7]),
        .merge_curve_luma_s7 (merged_luma_s7[pixel]),
        .merge_curve_knots_s8(knots_s8),
        .curve_merge_gain_s14(curve_merge_gain_s14[pixel])
    );
  end

  // merged values wait beside the curve
  logic [14:8][1:0][HDR_LUMA_W-1:0] luma_wait_q;
  logic signed [15:9][1:0][HDR_CHROMA_W-1:0] chroma_wait_q;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      luma_wait_q[8] <= merged_luma_s7;
    end
    if (valid_q[8]) begin
      chroma_wait_q[9] <= merged_chroma_s8;
    end
    for (int stage = 9; stage <= 14; stage++) begin
      if (valid_q[stage-1]) begin
        luma_wait_q[stage] <= luma_wait_q[stage-1];
      end
    end
    for (int stage = 10; stage <= 15; stage++) begin
      if (valid_q[stage-1]) begin
        chroma_wait_q[stage] <= chroma_wait_q[stage-1];
      end
    end
  end

  // stage 15: pair gain sum, luma gain products in two halves
  logic [GAIN_SUM_W-1:0] gain_sum_s15;
  logic [1:0][LUMA_HALF_W-1:0] luma_low_s15;
  logic [1:0][LUMA_HALF_W-1:0] luma_high_s15;

  always_ff @(posedge clk) begin
    if (valid_q[14]) begin
      if (side_q[14].lone) begin
        gain_sum_s15 <= {curve_merge_gain_s14[0], 1'b0};
      end else begin
        gain_sum_s15 <= GAIN_SUM_W'(curve_merge_gain_s14[0]) + GAIN_SUM_W'(curve_merge_gain_s14[1]);
      end
      for (int pixel = 0; pixel < 2; pixel++) begin
        luma_low_s15[pixel] <= LUMA_HALF_W'(luma_wait_q[14][pixel])
            * LUMA_HALF_W'(curve_merge_gain_s14[pixel][LUMA_SPLIT-1:0]);
        luma_high_s15[pixel] <= LUMA_HALF_W'(luma_wait_q[14][pixel])
            * LUMA_HALF_W'(curve_merge_gain_s14[pixel][HDR_KNOT_W-1:LUMA_SPLIT]);
      end
    end
  end

  // stage 16: luma gain products, chroma gain products in two halves
  logic [1:0][LUMA_PROD_W-1:0] luma_prod_s16;
  logic signed [1:0][CHROMA_LOW_W-1:0] chroma_low_s16;
  logic signed [1:0][CHROMA_HIGH_W-1:0] chroma_high_s16;

  always_ff @(posedge clk) begin
    if (valid_q[15]) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        luma_prod_s16[pixel] <= (LUMA_PROD_W'(luma_high_s15[pixel]) << LUMA_SPLIT)
            + LUMA_PROD_W'(luma_low_s15[pixel]);
        chroma_low_s16[pixel] <= CHROMA_LOW_W'($signed(
            chroma_wait_q[15][pixel]
        )) * $signed(
            {1'b0, gain_sum_s15[CHROMA_SPLIT-1:0]}
        );
        chroma_high_s16[pixel] <= CHROMA_HIGH_W'($signed(
            chroma_wait_q[15][pixel]
        )) * $signed(
            {1'b0, gain_sum_s15[GAIN_SUM_W-1:CHROMA_SPLIT]}
        );
      end
    end
  end

  // stage 17: rounded luma, chroma gain products
  logic [1:0][LUMA_ROUND_W-1:0] luma_floor_s16;
  logic [1:0] luma_carry_s16;

  always_comb begin
    for (int pixel = 0; pixel < 2; pixel++) begin
      luma_floor_s16[pixel] = luma_prod_s16[pixel][LUMA_PROD_W-1:LUMA_FRAC];
      luma_carry_s16[pixel] = luma_prod_s16[pixel][LUMA_FRAC-1]
          && ((|luma_prod_s16[pixel][LUMA_FRAC-2:0]) || luma_floor_s16[pixel][0]);
    end
  end

  logic [1:0][LUMA_ROUND_W-1:0] luma_round_s17;
  logic signed [1:0][CHROMA_PROD_W-1:0] chroma_prod_s17;

  always_ff @(posedge clk) begin
    if (valid_q[16]) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        luma_round_s17[pixel] <= luma_floor_s16[pixel] + LUMA_ROUND_W'(luma_carry_s16[pixel]);
        chroma_prod_s17[pixel] <= (CHROMA_PROD_W'($signed(
            chroma_high_s16[pixel]
        )) <<< CHROMA_SPLIT) + CHROMA_PROD_W'($signed(
            chroma_low_s16[pixel]
        ));
      end
    end
  end

  // stage 18: clamped luma, rounded chroma
  logic signed [1:0][CHROMA_ROUND_W-1:0] chroma_floor_s17;
  logic [1:0] chroma_carry_s17;

  always_comb begin
    for (int pixel = 0; pixel < 2; pixel++) begin
      chroma_floor_s17[pixel] = chroma_prod_s17[pixel][CHROMA_PROD_W-1:CHROMA_FRAC];
      chroma_carry_s17[pixel] = chroma_prod_s17[pixel][CHROMA_FRAC-1]
          && ((|chroma_prod_s17[pixel][CHROMA_FRAC-2:0]) || chroma_floor_s17[pixel][0]);
    end
  end

  logic [1:0][PIX_W-1:0] luma_out_s18;
  logic signed [1:0][CHROMA_ROUND_W-1:0] chroma_round_s18;

  always_ff @(posedge clk) begin
    if (valid_q[17]) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        if (|luma_round_s17[pixel][LUMA_ROUND_W-1:PIX_W]) begin
          luma_out_s18[pixel] <= PIX_MAX;
        end else begin
          luma_out_s18[pixel] <= luma_round_s17[pixel][PIX_W-1:0];
        end
        chroma_round_s18[pixel] <= $signed(
            chroma_floor_s17[pixel]
        ) + $signed(
            {{(CHROMA_ROUND_W - 1) {1'b0}}, chroma_carry_s17[pixel]}
        );
      end
    end
  end

  // stage 19: chroma offset and clamp
  logic [1:0][PIX_W-1:0] luma_out_s19;
  logic [1:0][PIX_W-1:0] chroma_out_s19;

  // between -512 and 511 the offset code is the value with its top bit inverted
  always_ff @(posedge clk) begin
    if (valid_q[18]) begin
      luma_out_s19 <= luma_out_s18;
      for (int pixel = 0; pixel < 2; pixel++) begin
        if ($signed(chroma_round_s18[pixel]) < -CHROMA_OFFSET) begin
          chroma_out_s19[pixel] <= '0;
        end else if ($signed(chroma_round_s18[pixel]) >= CHROMA_OFFSET) begin
          chroma_out_s19[pixel] <= PIX_MAX;
        end else begin
          chroma_out_s19[pixel] <= {
            ~chroma_round_s18[pixel][PIX_W-1], chroma_round_s18[pixel][PIX_W-2:0]
          };
        end
      end
    end
  end

  // stage 20: output words, passed-through pixels
  always_ff @(posedge clk) begin
    if (valid_q[19]) begin
      for (int pixel = 0; pixel < 2; pixel++) begin
        if (side_q[19].pass) begin
          merge_ctrl_data[pixel] <= AXIS_DATA_W'(side_q[19].short_pix[pixel]);
        end else begin
          merge_ctrl_data[pixel] <= AXIS_DATA_W'({chroma_out_s19[pixel], luma_out_s19[pixel]});
        end
      end
    end
  end

  assign merge_ctrl_valid = valid_q[HDR_MERGE_STAGES];

endmodule

module egb_hdr_curve
  import egb_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  merge_curve_valid_s7,
    input  logic [HDR_LUMA_W-1:0]                 merge_curve_luma_s7,
    input  logic [ HDR_KNOTS-1:0][HDR_KNOT_W-1:0] merge_curve_knots_s8,
    output logic [HDR_KNOT_W-1:0]                 curve_merge_gain_s14
);

  localparam int unsigned FIRST_EXP = 4;
  localparam int unsigned EXP_W = $clog2(HDR_LUMA_W);
  localparam int unsigned OCTAVE_W = $clog2(HDR_LUMA_W - FIRST_EXP);
  localparam int unsigned FRACTION_W = HDR_LUMA_W - 1;
  localparam int unsigned POSITION_W = FRACTION_W - 2;
  localparam int unsigned POSITION_SPLIT = 9;
  localparam int unsigned SEGMENT_W = OCTAVE_W + 2;
  localparam int unsigned SEGMENTS = HDR_KNOTS - 1;
  localparam int unsigned STEP_W = HDR_KNOT_W + 1;
  localparam int unsigned STEP_LOW_W = STEP_W + POSITION_SPLIT + 1;
  localparam int unsigned STEP_HIGH_W = STEP_W + POSITION_W - POSITION_SPLIT + 1;
  localparam int unsigned STEP_PROD_W = STEP_W + POSITION_W + 1;

  logic [13:8] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[12:8], merge_curve_valid_s7};
    end
  end

  // stage 8: segment and position from the leading one
  logic [EXP_W-1:0] exponent_s7;
  logic [FRACTION_W-1:0] fraction_s7;
  logic below_s7;

  // below 16 the gain is knot 0, which segment 0 at position 0 gives
  always_comb begin
    exponent_s7 = EXP_W'(FIRST_EXP);
    for (int bit_index = FIRST_EXP + 1; bit_index < HDR_LUMA_W; bit_index++) begin
      if (merge_curve_luma_s7[bit_index]) begin
        exponent_s7 = EXP_W'(bit_index);
      end
    end
    below_s7 = ~|merge_curve_luma_s7[HDR_LUMA_W-1:FIRST_EXP];
    fraction_s7 = FRACTION_W'(merge_curve_luma_s7 << (EXP_W'(FRACTION_W) - exponent_s7));
  end

  logic [ SEGMENT_W-1:0] segment_s8;
  logic [POSITION_W-1:0] position_s8;

  always_ff @(posedge clk) begin
    if (merge_curve_valid_s7) begin
      if (below_s7) begin
        segment_s8  <= '0;
        position_s8 <= '0;
      end else begin
        segment_s8 <= {
          OCTAVE_W'(exponent_s7 - EXP_W'(FIRST_EXP)), fraction_s7[FRACTION_W-1:POSITION_W]
        };
        position_s8 <= fraction_s7[POSITION_W-1:0];
      end
    end
  end

  // stage 9: the two knots around the segment
  logic [SEGMENTS-1:0][HDR_KNOT_W-1:0] knots_base_s8;
  logic [SEGMENTS-1:0][HDR_KNOT_W-1:0] knots_next_s8;

  always_comb begin
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      knots_base_s8[segment] = merge_curve_knots_s8[segment];
      knots_next_s8[segment] = merge_curve_knots_s8[segment+1];
    end
  end

  logic [POSITION_W-1:0] position_s9;
  logic [HDR_KNOT_W-1:0] knot_base_s9;
  logic [HDR_KNOT_W-1:0] knot_next_s9;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      position_s9  <= position_s8;
      knot_base_s9 <= knots_base_s8[segment_s8];
      knot_next_s9 <= knots_next_s8[segment_s8];
    end
  end

  // stage 10: knot step
  logic [POSITION_W-1:0] position_s10;
  logic [HDR_KNOT_W-1:0] knot_base_s10;
  logic signed [STEP_W-1:0] knot_step_s10;

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      position_s10  <= position_s9;
      knot_base_s10 <= knot_base_s9;
      knot_step_s10 <= $signed({1'b0, knot_next_s9}) - $signed({1'b0, knot_base_s9});
    end
  end

  // stage 11: step products in two halves of the position
  logic [HDR_KNOT_W-1:0] knot_base_s11;
  logic signed [STEP_LOW_W-1:0] step_low_s11;
  logic signed [STEP_HIGH_W-1:0] step_high_s11;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      knot_base_s11 <= knot_base_s10;
      step_low_s11 <= STEP_LOW_W'(knot_step_s10) * $signed(
          {1'b0, position_s10[POSITION_SPLIT-1:0]}
      );
      step_high_s11 <= STEP_HIGH_W'(knot_step_s10) * $signed(
          {1'b0, position_s10[POSITION_W-1:POSITION_SPLIT]}
      );
    end
  end

  // stage 12: step product
  logic [HDR_KNOT_W-1:0] knot_base_s12;
  logic signed [STEP_PROD_W-1:0] step_prod_s12;

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      knot_base_s12 <= knot_base_s11;
      step_prod_s12 <= (STEP_PROD_W'(step_high_s11) <<< POSITION_SPLIT)
          + STEP_PROD_W'(step_low_s11);
    end
  end

  // stage 13: interpolated gain before rounding
  logic [HDR_KNOT_W-1:0] gain_floor_s13;
  logic gain_half_s13;
  logic gain_sticky_s13;

  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      gain_floor_s13 <= HDR_KNOT_W'($signed(
          {1'b0, knot_base_s12}
      ) + (step_prod_s12 >>> POSITION_W));
      gain_half_s13 <= step_prod_s12[POSITION_W-1];
      gain_sticky_s13 <= |step_prod_s12[POSITION_W-2:0];
    end
  end

  // stage 14: rounded gain
  always_ff @(posedge clk) begin
    if (valid_q[13]) begin
      curve_merge_gain_s14 <= gain_floor_s13
          + HDR_KNOT_W'(gain_half_s13 && (gain_sticky_s13 || gain_floor_s13[0]));
    end
  end

endmodule

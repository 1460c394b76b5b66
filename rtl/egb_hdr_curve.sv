module egb_hdr_curve
  import egb_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  merge_curve_valid_s7,
    input  logic [HDR_LUMA_W-1:0]                 merge_curve_luma_s7,
    input  logic [ HDR_KNOTS-1:0][HDR_KNOT_W-1:0] merge_curve_knots_s8,
    output logic [HDR_KNOT_W-1:0]                 curve_merge_gain_s13
);

  localparam int unsigned EXP_W = $clog2(HDR_LUMA_W);
  localparam int unsigned FRACTION_W = HDR_LUMA_W - 1;
  localparam int unsigned POSITION_W = FRACTION_W - 2;
  localparam int unsigned SEGMENT_W = EXP_W + 2;
  localparam int unsigned SEGMENTS = HDR_KNOTS - 1;
  localparam int unsigned STEP_W = HDR_KNOT_W + 1;
  localparam int unsigned STEP_PROD_W = STEP_W + POSITION_W + 1;

  logic [12:8] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[11:8], merge_curve_valid_s7};
    end
  end

  // stage 8: segment and position from the leading one
  logic [EXP_W-1:0] exponent_s7;
  logic [FRACTION_W-1:0] fraction_s7;

  always_comb begin
    exponent_s7 = '0;
    for (int bit_index = 1; bit_index < HDR_LUMA_W; bit_index++) begin
      if (merge_curve_luma_s7[bit_index]) begin
        exponent_s7 = EXP_W'(bit_index);
      end
    end
    fraction_s7 = FRACTION_W'(merge_curve_luma_s7 << (EXP_W'(FRACTION_W) - exponent_s7));
  end

  logic [ SEGMENT_W-1:0] segment_s8;
  logic [POSITION_W-1:0] position_s8;

  always_ff @(posedge clk) begin
    if (merge_curve_valid_s7) begin
      segment_s8  <= {exponent_s7, fraction_s7[FRACTION_W-1:POSITION_W]};
      position_s8 <= fraction_s7[POSITION_W-1:0];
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

  // stage 11: step product
  logic [HDR_KNOT_W-1:0] knot_base_s11;
  logic signed [STEP_PROD_W-1:0] step_prod_s11;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      knot_base_s11 <= knot_base_s10;
      step_prod_s11 <= STEP_PROD_W'(knot_step_s10) * $signed({1'b0, position_s10});
    end
  end

  // stage 12: interpolated gain before rounding
  logic [HDR_KNOT_W-1:0] gain_floor_s12;
  logic gain_half_s12;
  logic gain_sticky_s12;

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      gain_floor_s12 <= HDR_KNOT_W'($signed(
          {1'b0, knot_base_s11}
      ) + (step_prod_s11 >>> POSITION_W));
      gain_half_s12 <= step_prod_s11[POSITION_W-1];
      gain_sticky_s12 <= |step_prod_s11[POSITION_W-2:0];
    end
  end

  // stage 13: rounded gain
  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      curve_merge_gain_s13 <= gain_floor_s12
          + HDR_KNOT_W'(gain_half_s12 && (gain_sticky_s12 || gain_floor_s12[0]));
    end
  end

endmodule

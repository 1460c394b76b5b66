module egb_tracker_div
  import egb_pkg::*;
  import egb_tracker_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 div_start,
    input  logic [TRK_SUM_W-1:0] div_numerator,
    input  logic [TRK_SUM_W-1:0] div_denominator,
    output logic                 div_done,
    output logic [   GAIN_W-1:0] div_quotient
);

  localparam int unsigned DIVIDEND_W = TRK_SUM_W + GAIN_FRAC;
  localparam int unsigned STEP_W = $clog2(DIVIDEND_W + 1);
  localparam logic [STEP_W-1:0] LAST_STEP = STEP_W'(DIVIDEND_W - 1);

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_SHIFT,
    DIV_ROUND_CMP,
    DIV_ROUND_ADD
  } div_state_e;

  div_state_e state_q;
  logic [STEP_W-1:0] step_q;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [TRK_SUM_W-1:0] denominator_q;
  logic [TRK_SUM_W-1:0] remainder_q;
  logic [GAIN_W-1:0] quotient_q;
  logic overflow_q;
  logic round_up_q;

  logic [TRK_SUM_W:0] partial;
  logic [TRK_SUM_W+1:0] trial;
  logic fits;
  logic [TRK_SUM_W:0] remainder_twice;
  logic round_up;
  logic [GAIN_W:0] rounded;

  // restoring step
  assign partial = {remainder_q, dividend_q[DIVIDEND_W-1]};
  assign trial = {1'b0, partial} - {2'b00, denominator_q};
  assign fits = !trial[TRK_SUM_W+1];

  // half to even
  assign remainder_twice = {remainder_q, 1'b0};
  assign round_up = (remainder_twice > {1'b0, denominator_q}) ||
      ((remainder_twice == {1'b0, denominator_q}) && quotient_q[0]);
  assign rounded = {1'b0, quotient_q} + {{GAIN_W{1'b0}}, round_up_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= DIV_IDLE;
      div_done <= 1'b0;
    end else begin
      div_done <= 1'b0;
      unique case (state_q)
        DIV_IDLE: begin
          if (div_start) begin
            state_q <= DIV_SHIFT;
          end
        end
        DIV_SHIFT: begin
          if (step_q == LAST_STEP) begin
            state_q <= DIV_ROUND_CMP;
          end
        end
        DIV_ROUND_CMP: begin
          state_q <= DIV_ROUND_ADD;
        end
        DIV_ROUND_ADD: begin
          state_q  <= DIV_IDLE;
          div_done <= 1'b1;
        end
        default: begin
          state_q <= DIV_IDLE;
        end
      endcase
    end
  end

  // the step count rests at zero outside the shift
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (state_q == DIV_SHIFT) begin
      step_q <= step_q + 1'b1;
    end else begin
      step_q <= '0;
    end
  end

  // datapath, the load and the shift exclude each other and stay separate ifs, so that
  // synthesis builds no x default for neither
  always_ff @(posedge clk) begin
    if (state_q == DIV_IDLE && div_start) begin
      dividend_q <= {div_numerator, {GAIN_FRAC{1'b0}}};
      denominator_q <= div_denominator;
      remainder_q <= '0;
      quotient_q <= '0;
      overflow_q <= 1'b0;
    end

    if (state_q == DIV_SHIFT) begin
      dividend_q  <= {dividend_q[DIVIDEND_W-2:0], 1'b0};
      remainder_q <= fits ? trial[TRK_SUM_W-1:0] : partial[TRK_SUM_W-1:0];
      quotient_q  <= {quotient_q[GAIN_W-2:0], fits};
      overflow_q  <= overflow_q | quotient_q[GAIN_W-1];
    end

    if (state_q == DIV_ROUND_CMP) begin
      round_up_q <= round_up;
    end

    if (state_q == DIV_ROUND_ADD) begin
      div_quotient <= (overflow_q || rounded[GAIN_W]) ? '1 : rounded[GAIN_W-1:0];
    end
  end

endmodule

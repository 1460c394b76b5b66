module egb_engine_sort
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  egb_engine_const_t [      1:0] frame_const,
    input  logic                          top_sort_valid_s20,
    input  logic                          top_sort_parity_s20,
    input  egb_engine_comp_t  [SLOTS-1:0] update_sort_comp_s20,
    output egb_pix_model_t                sort_top_model_s24
);

  localparam int unsigned SQUARE_W = 2 * WEIGHT_W;
  localparam int unsigned KEY_W = SQUARE_W + VAR_W;
  localparam int unsigned MU12_SHIFT = MU_PROMOTE;
  localparam int unsigned VAR12_SHIFT = VAR_PROMOTE;
  localparam logic [MU12_W:0] MU12_MAX = {1'b0, {MU12_W{1'b1}}};

  logic [2:0] valid_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[1:0], top_sort_valid_s20};
    end
  end

  // stage 21: squared weights, demoted candidates
  logic [SLOTS-1:0][ MU12_W:0] mu12_s20;
  logic [SLOTS-1:0][VAR12_W:0] var12_s20;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [ MU12_W:0] mu_quotient;
      logic [VAR12_W:0] var_quotient;
      logic [ MU_W-1:0] mu_value;
      logic [VAR_W-1:0] var_value;
      mu_value = update_sort_comp_s20[slot].mu;
      var_value = update_sort_comp_s20[slot].variance;
      mu_quotient = (MU12_W + 1)'(mu_value >> MU12_SHIFT);
      if (mu_value[MU12_SHIFT-1] && ((|mu_value[MU12_SHIFT-2:0]) || mu_quotient[0])) begin
        mu_quotient = mu_quotient + 1'b1;
      end
      var_quotient = (VAR12_W + 1)'(var_value >> VAR12_SHIFT);
      if (var_value[VAR12_SHIFT-1] && ((|var_value[VAR12_SHIFT-2:0]) || var_quotient[0])) begin
        var_quotient = var_quotient + 1'b1;
      end
      mu12_s20[slot]  = mu_quotient;
      var12_s20[slot] = var_quotient;
    end
  end

  logic parity_s21;
  egb_engine_comp_t [SLOTS-1:0] comp_s21;
  logic [SLOTS-1:0][SQUARE_W-1:0] square_s21;
  logic [SLOTS-1:0][MU12_W:0] mu12_s21;
  logic [SLOTS-1:0][VAR12_W:0] var12_s21;

  always_ff @(posedge clk) begin
    if (top_sort_valid_s20) begin
      parity_s21 <= top_sort_parity_s20;
      comp_s21   <= update_sort_comp_s20;
      for (int slot = 0; slot < SLOTS; slot++) begin
        square_s21[slot] <= SQUARE_W'(update_sort_comp_s20[slot].weight)
            * SQUARE_W'(update_sort_comp_s20[slot].weight);
      end
      mu12_s21  <= mu12_s20;
      var12_s21 <= var12_s20;
    end
  end

  // stage 22: cross products, slot 1 and 2 ceiling
  logic [VAR12_W-1:0] var12_ceil_s21;

  assign var12_ceil_s21 = frame_const[parity_s21].var12_ceil;

  logic parity_s22;
  egb_engine_comp_t [SLOTS-1:0] comp_s22;
  logic [SLOTS-1:0][SLOTS-1:0][KEY_W-1:0] key_s22;
  logic [SLOTS-1:0][MU12_W-1:0] mu12_s22;
  logic [SLOTS-1:0][VAR12_W-1:0] var12_s22;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[0]) begin
      parity_s22 <= parity_s21;
      comp_s22   <= comp_s21;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int other = 0; other < SLOTS; other++) begin
          key_s22[slot][other] <= KEY_W'(square_s21[slot]) * KEY_W'(comp_s21[other].variance);
        end
        mu12_s22[slot] <= (mu12_s21[slot] > MU12_MAX) ? MU12_MAX[MU12_W-1:0] : mu12_s21[slot][MU12_W-1:0];
        if (var12_s21[slot] > (VAR12_W + 1)'(var12_ceil_s21)) begin
          var12_s22[slot] <= var12_ceil_s21;
        end else begin
          var12_s22[slot] <= var12_s21[slot][VAR12_W-1:0];
        end
      end
    end
  end

  // stage 23: pairwise order, slot 1 and 2 floor
  logic [VAR12_W-1:0] var12_floor_s22;
  logic [2:0] ahead_s22;

  assign var12_floor_s22 = frame_const[parity_s22].var12_floor;

  // slot 1 over 0, slot 2 over 0, slot 2 over 1
  always_comb begin
    for (int pair = 0; pair < 3; pair++) begin
      int low;
      int high;
      low  = (pair == 2) ? 1 : 0;
      high = (pair == 0) ? 1 : 2;
      if (comp_s22[high].weight == '0) begin
        ahead_s22[pair] = 1'b0;
      end else if (comp_s22[low].weight == '0) begin
        ahead_s22[pair] = 1'b1;
      end else begin
        ahead_s22[pair] = key_s22[high][low] > key_s22[low][high];
      end
    end
  end

  logic [2:0] ahead_s23;
  egb_engine_comp_t [SLOTS-1:0] comp_s23;
  logic [SLOTS-1:0][MU12_W-1:0] mu12_s23;
  logic [SLOTS-1:0][VAR12_W-1:0] var12_s23;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[1]) begin
      ahead_s23 <= ahead_s22;
      comp_s23  <= comp_s22;
      mu12_s23  <= mu12_s22;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (var12_s22[slot] < var12_floor_s22) begin
          var12_s23[slot] <= var12_floor_s22;
        end else begin
          var12_s23[slot] <= var12_s22[slot];
        end
      end
    end
  end

  // stage 24: ranks and packing
  logic [SLOTS-1:0][1:0] rank_s23;
  egb_pix_model_t model_s23;

  assign rank_s23[0] = 2'(ahead_s23[0]) + 2'(ahead_s23[1]);
  assign rank_s23[1] = 2'(!ahead_s23[0]) + 2'(ahead_s23[2]);
  assign rank_s23[2] = 2'(!ahead_s23[1]) + 2'(!ahead_s23[2]);

  always_comb begin
    model_s23 = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      case (rank_s23[slot])
        2'd0: begin
          model_s23.w0   = comp_s23[slot].weight;
          model_s23.mu0  = comp_s23[slot].mu;
          model_s23.var0 = comp_s23[slot].variance;
        end
        2'd1: begin
          model_s23.w1   = comp_s23[slot].weight;
          model_s23.mu1  = mu12_s23[slot];
          model_s23.var1 = var12_s23[slot];
        end
        default: begin
          model_s23.mu2  = mu12_s23[slot];
          model_s23.var2 = var12_s23[slot];
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe_q[2]) begin
      sort_top_model_s24 <= model_s23;
    end
  end

endmodule

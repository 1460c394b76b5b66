module egb_engine_sort
  import egb_pkg::*;
  import egb_engine_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  egb_engine_const_t [      1:0] frame_const,
    input  logic                          top_sort_valid_s21,
    input  logic                          top_sort_parity_s21,
    input  egb_engine_comp_t  [SLOTS-1:0] update_sort_comp_s21,
    output egb_pix_model_t                sort_top_model_s27
);

  localparam int unsigned SQUARE_W = 2 * WEIGHT_W;
  localparam int unsigned KEY_W = SQUARE_W + VAR12_W;
  localparam int unsigned MU12_SHIFT = MU_PROMOTE;
  localparam int unsigned VAR12_SHIFT = VAR_PROMOTE;
  localparam logic [MU12_W:0] MU12_MAX = {1'b0, {MU12_W{1'b1}}};

  logic [4:0] valid_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[3:0], top_sort_valid_s21};
    end
  end

  // stage 22: squared weights, rounded slot 1 and 2 values
  logic [SLOTS-1:0][ MU12_W:0] mu12_s21;
  logic [SLOTS-1:0][VAR12_W:0] var12_s21;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [ MU12_W:0] mu_quotient;
      logic [VAR12_W:0] var_quotient;
      logic [ MU_W-1:0] mu_value;
      logic [VAR_W-1:0] var_value;
      mu_value = update_sort_comp_s21[slot].mu;
      var_value = update_sort_comp_s21[slot].variance;
      mu_quotient = (MU12_W + 1)'(mu_value >> MU12_SHIFT);
      if (mu_value[MU12_SHIFT-1] && ((|mu_value[MU12_SHIFT-2:0]) || mu_quotient[0])) begin
        mu_quotient = mu_quotient + 1'b1;
      end
      var_quotient = (VAR12_W + 1)'(var_value >> VAR12_SHIFT);
      if (var_value[VAR12_SHIFT-1] && ((|var_value[VAR12_SHIFT-2:0]) || var_quotient[0])) begin
        var_quotient = var_quotient + 1'b1;
      end
      mu12_s21[slot]  = mu_quotient;
      var12_s21[slot] = var_quotient;
    end
  end

  logic parity_s22;
  egb_engine_comp_t [SLOTS-1:0] comp_s22;
  logic [SLOTS-1:0][SQUARE_W-1:0] square_s22;
  logic [SLOTS-1:0][MU12_W:0] mu12_s22;
  logic [SLOTS-1:0][VAR12_W:0] var12_s22;

  always_ff @(posedge clk) begin
    if (top_sort_valid_s21) begin
      parity_s22 <= top_sort_parity_s21;
      comp_s22   <= update_sort_comp_s21;
      for (int slot = 0; slot < SLOTS; slot++) begin
        square_s22[slot] <= SQUARE_W'(update_sort_comp_s21[slot].weight)
            * SQUARE_W'(update_sort_comp_s21[slot].weight);
      end
      mu12_s22  <= mu12_s21;
      var12_s22 <= var12_s21;
    end
  end

  // stage 23: slot 1 and 2 mean limit and variance ceiling
  logic [VAR12_W-1:0] var12_ceil_s22;

  assign var12_ceil_s22 = frame_const[parity_s22].var12_ceil;

  logic parity_s23;
  egb_engine_comp_t [SLOTS-1:0] comp_s23;
  logic [SLOTS-1:0][SQUARE_W-1:0] square_s23;
  logic [SLOTS-1:0][MU12_W-1:0] mu12_s23;
  logic [SLOTS-1:0][VAR12_W-1:0] var12_s23;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[0]) begin
      parity_s23 <= parity_s22;
      comp_s23   <= comp_s22;
      square_s23 <= square_s22;
      for (int slot = 0; slot < SLOTS; slot++) begin
        mu12_s23[slot] <= (mu12_s22[slot] > MU12_MAX) ? MU12_MAX[MU12_W-1:0] : mu12_s22[slot][MU12_W-1:0];
        if (var12_s22[slot] > (VAR12_W + 1)'(var12_ceil_s22)) begin
          var12_s23[slot] <= var12_ceil_s22;
        end else begin
          var12_s23[slot] <= var12_s22[slot][VAR12_W-1:0];
        end
      end
    end
  end

  // stage 24: slot 1 and 2 variance floor, which gives every slot its sort variance
  logic [VAR12_W-1:0] var12_floor_s23;

  assign var12_floor_s23 = frame_const[parity_s23].var12_floor;

  egb_engine_comp_t [SLOTS-1:0] comp_s24;
  logic [SLOTS-1:0][SQUARE_W-1:0] square_s24;
  logic [SLOTS-1:0][MU12_W-1:0] mu12_s24;
  logic [SLOTS-1:0][VAR12_W-1:0] coarse_s24;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[1]) begin
      comp_s24   <= comp_s23;
      square_s24 <= square_s23;
      mu12_s24   <= mu12_s23;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (var12_s23[slot] < var12_floor_s23) begin
          coarse_s24[slot] <= var12_floor_s23;
        end else begin
          coarse_s24[slot] <= var12_s23[slot];
        end
      end
    end
  end

  // stage 25: cross products
  egb_engine_comp_t [SLOTS-1:0] comp_s25;
  logic [SLOTS-1:0][SLOTS-1:0][KEY_W-1:0] key_s25;
  logic [SLOTS-1:0][MU12_W-1:0] mu12_s25;
  logic [SLOTS-1:0][VAR12_W-1:0] coarse_s25;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[2]) begin
      comp_s25   <= comp_s24;
      mu12_s25   <= mu12_s24;
      coarse_s25 <= coarse_s24;
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int other = 0; other < SLOTS; other++) begin
          key_s25[slot][other] <= KEY_W'(square_s24[slot]) * KEY_W'(coarse_s24[other]);
        end
      end
    end
  end

  // stage 26: pairwise order
  logic [2:0] ahead_s25;

  // slot 1 over 0, slot 2 over 0, slot 2 over 1
  always_comb begin
    for (int pair = 0; pair < 3; pair++) begin
      int low;
      int high;
      low  = (pair == 2) ? 1 : 0;
      high = (pair == 0) ? 1 : 2;
      if (comp_s25[high].weight == '0) begin
        ahead_s25[pair] = 1'b0;
      end else if (comp_s25[low].weight == '0) begin
        ahead_s25[pair] = 1'b1;
      end else begin
        ahead_s25[pair] = key_s25[high][low] > key_s25[low][high];
      end
    end
  end

  logic [2:0] ahead_s26;
  egb_engine_comp_t [SLOTS-1:0] comp_s26;
  logic [SLOTS-1:0][MU12_W-1:0] mu12_s26;
  logic [SLOTS-1:0][VAR12_W-1:0] coarse_s26;

  always_ff @(posedge clk) begin
    if (valid_pipe_q[3]) begin
      ahead_s26  <= ahead_s25;
      comp_s26   <= comp_s25;
      mu12_s26   <= mu12_s25;
      coarse_s26 <= coarse_s25;
    end
  end

  // stage 27: ranks and packing
  logic [SLOTS-1:0][1:0] behind_s26;
  logic [SLOTS-1:0] first_s26;
  logic [SLOTS-1:0] second_s26;
  logic [SLOTS-1:0] third_s26;
  egb_pix_model_t model_s26;

  // the two slots that can go ahead of each slot, decoded to its rank without an add
  assign behind_s26[0] = {ahead_s26[1], ahead_s26[0]};
  assign behind_s26[1] = {ahead_s26[2], !ahead_s26[0]};
  assign behind_s26[2] = {!ahead_s26[2], !ahead_s26[1]};

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      first_s26[slot]  = !behind_s26[slot][0] && !behind_s26[slot][1];
      second_s26[slot] = behind_s26[slot][0] ^ behind_s26[slot][1];
      third_s26[slot]  = behind_s26[slot][0] && behind_s26[slot][1];
    end
  end

  always_comb begin
    model_s26 = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (first_s26[slot]) begin
        model_s26.w0   = model_s26.w0 | comp_s26[slot].weight;
        model_s26.mu0  = model_s26.mu0 | comp_s26[slot].mu;
        model_s26.var0 = model_s26.var0 | comp_s26[slot].variance;
      end
      if (second_s26[slot]) begin
        model_s26.w1   = model_s26.w1 | comp_s26[slot].weight;
        model_s26.mu1  = model_s26.mu1 | mu12_s26[slot];
        model_s26.var1 = model_s26.var1 | coarse_s26[slot];
      end
      if (third_s26[slot]) begin
        model_s26.mu2  = model_s26.mu2 | mu12_s26[slot];
        model_s26.var2 = model_s26.var2 | coarse_s26[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe_q[4]) begin
      sort_top_model_s27 <= model_s26;
    end
  end

endmodule

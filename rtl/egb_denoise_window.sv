module egb_denoise_window
  import egb_pkg::*;
  import egb_denoise_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned DELAY_DEPTH = 9 * MAX_WIDTH,
    localparam int unsigned DELAY_COUNT_W = $clog2(DELAY_DEPTH + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      res_denoise_valid,
    output logic                                      denoise_res_ready,
    // position, zone and class fields are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_result_t                               res_denoise_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  egb_denoise_settings_t                     res_settings,
    input  logic                  [DELAY_COUNT_W-1:0] delay_count,
    output logic                                      window_delay_valid,
    output egb_denoise_cand_t                         window_delay_cand,
    output logic                  [      COORD_W-1:0] window_delay_x,
    output logic                  [      COORD_W-1:0] window_delay_line,
    output logic                                      window_idle
);

  localparam int unsigned RAM_DEPTH = (MAX_WIDTH + 1) / 2;
  localparam int unsigned ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned WORD_W = $bits(egb_denoise_word_t);
  localparam int unsigned BG_STAGES = 8;
  localparam int unsigned PENDING_W = 6;
  localparam egb_denoise_sample_t OUTSIDE = '{pad: 1'b1, default: '0};

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FRAME,
    ST_DRAIN,
    ST_FLUSH
  } state_e;

  // one pixel of the incoming pair, as the background candidate needs it
  typedef struct packed {
    logic             pad;
    logic             matched;
    logic             near_rank0;
    logic [7:0]       confidence;
    logic [MU_W-1:0]  target;
    logic [MU_W-1:0]  chroma_mean;
    logic [PIX_W-1:0] luma;
    logic [PIX_W-1:0] chroma;
  } pixel_t;

  // background lane of the write path
  typedef struct packed {
    logic              write;
    logic [ADDR_W-1:0] addr;
    egb_denoise_word_t word;
    pixel_t [1:0]      pix;
  } bg_step_t;

  localparam egb_denoise_column_t COLUMN_OUTSIDE = egb_denoise_column_t'({{10{OUTSIDE}}, 42'd0});

  // frame settings
  logic [COORD_W-1:0] last_col_q;
  logic [COORD_W-1:0] last_line_q;
  logic color_q;
  logic [Q8_W-1:0] strength_q;
  logic [Q8_W-1:0] strength_inv_q;
  logic [THRESH_W-1:0] thresh_q;
  logic [Q8_W-1:0] strength_rom;
  logic [STRENGTH_W-1:0] strength_index;

  // issue
  state_e state_q;
  state_e state_d;
  logic even_valid_q;
  pixel_t even_q;
  pixel_t pixel_in;
  logic [COORD_W-1:0] col_q;
  logic [COORD_W-1:0] line_q;
  logic [3:0] line_ge_q;
  logic drain_second_q;
  logic gap_q;
  logic [PENDING_W-1:0] pending_q;
  logic credit;
  logic credit_q;
  logic pipe_empty_q;
  logic frame_ok;
  logic frame_start;
  logic running_q;
  logic in_even;
  logic in_odd_ok;
  logic take_even;
  logic issue_pixel;
  logic issue_cut;
  logic issue_drain;
  logic issue_flush;
  logic issue_step;
  logic emit;
  logic row_end;
  logic reader_reset;
  egb_denoise_column_t column_new;
  egb_denoise_column_t column_left_q;
  egb_denoise_column_t column_right_q;
  egb_denoise_word_t word_head;
  egb_denoise_word_t word_back;

  // line buffer reads
  logic [ADDR_W-1:0] rd_word_q;
  logic rd_inflight_q;
  logic rd_req;
  logic [1:0] queue_count_q;
  logic queue_pop;
  logic queue_push;
  egb_denoise_word_t queue_q[2];
  logic ram_req;
  logic ram_write;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;

  // background lanes
  logic [BG_STAGES:1] bg_valid_q;
  bg_step_t bg_step_q[BG_STAGES];
  logic [1:0][Q8_W-1:0] trust2_q;
  logic [1:0] elig2_q;
  logic [1:0][Q16_W-1:0] weight3_q;
  logic [Q8_W-1:0] trust_min3_q;
  logic [1:0] elig3_q;
  logic [1:0][Q16_W-1:0] weight4_q;
  logic [1:0][Q16_W-1:0] weight_inv4_q;
  logic [Q16_W-1:0] chroma_weight4_q;
  logic [1:0] elig4_q;
  logic [1:0][PIX_W+Q16_W+1:0] luma_own5_q;
  logic [1:0][PIX_W+Q16_W+1:0] luma_mean5_q;
  logic [Q16_W-1:0] chroma_weight5_q;
  logic [Q16_W-1:0] chroma_weight_inv5_q;
  logic [1:0] elig5_q;
  logic [1:0][PIX_W+Q16_W+2:0] luma_sum6_q;
  logic [1:0][PIX_W+Q16_W+1:0] chroma_own6_q;
  logic [1:0][PIX_W+Q16_W+1:0] chroma_mean6_q;
  logic [1:0] elig6_q;
  logic [1:0][PIX_W:0] luma_bg7_q;
  logic [1:0][PIX_W+Q16_W+2:0] chroma_sum7_q;
  logic [1:0] elig7_q;
  logic [1:0][PIX_W:0] luma_bg8_q;
  logic [1:0][PIX_W:0] chroma_bg8_q;
  logic [1:0] elig8_q;
  egb_denoise_bg_t [1:0] bg_new;
  logic wr_valid_q;
  logic [ADDR_W-1:0] wr_addr_q;
  egb_denoise_word_t wr_word_q;

  // filter jobs
  logic job_valid_q;
  logic job_phase_q;
  egb_denoise_job_t job_q;
  egb_denoise_job_t job_d;
  logic filter_window_busy;

  // the parts of a result that the unit uses
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic pixel_t pixel_of(input egb_result_t result);
    pixel_t pixel;
    pixel.pad = result.pad;
    pixel.matched = result.matched;
    pixel.near_rank0 = result.near_rank0;
    pixel.confidence = result.confidence;
    pixel.target = result.near_rank0 ? result.mu_rank0 : result.mu_match;
    pixel.chroma_mean = result.x[0] ? result.cmu_cr : result.cmu_cb;
    pixel.luma = result.luma;
    pixel.chroma = result.chroma;
    return pixel;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // frame settings
  assign strength_index = res_settings.strength;

  egb_denoise_rom_strength u_strength (
      .rom_index(strength_index),
      .rom_value(strength_rom)
  );

  assign frame_ok = (state_q == ST_IDLE) && pipe_empty_q;
  assign frame_start = res_denoise_valid && denoise_res_ready && frame_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_col_q <= COORD_W'(MIN_WIDTH / 2 - 1);
      last_line_q <= COORD_W'(MIN_HEIGHT - 1);
      color_q <= 1'b0;
      strength_q <= '0;
      strength_inv_q <= Q8_ONE;
      thresh_q <= '0;
    end else if (frame_start) begin
      last_col_q <= (res_settings.width >> 1) - 1'b1;
      last_line_q <= res_settings.height - 1'b1;
      color_q <= res_settings.color;
      strength_q <= strength_rom;
      strength_inv_q <= Q8_ONE - strength_rom;
      thresh_q <= {strength_index, 1'b0};
    end
  end

  // issue
  // The credit is registered, so it keeps room for the step issued in the clock it was formed.
  assign credit = credit_q;
  assign row_end = (col_q == last_col_q);
  assign in_even = !res_denoise_result.x[0];
  assign in_odd_ok = credit && !gap_q && (queue_count_q != '0) && even_valid_q
      && (state_q == ST_FRAME);

  always_comb begin
    denoise_res_ready = 1'b0;
    if (!running_q) begin
      denoise_res_ready = 1'b0;
    end else if (res_denoise_result.cut) begin
      denoise_res_ready = credit && !gap_q && ((state_q == ST_FRAME) || frame_ok);
    end else if (in_even) begin
      denoise_res_ready = !even_valid_q && ((state_q == ST_FRAME) || frame_ok);
    end else begin
      denoise_res_ready = in_odd_ok;
    end
  end

  assign take_even = res_denoise_valid && denoise_res_ready && !res_denoise_result.cut && in_even;
  assign issue_pixel = res_denoise_valid && denoise_res_ready && !res_denoise_result.cut && !in_even;
  assign issue_cut = res_denoise_valid && denoise_res_ready && res_denoise_result.cut;
  assign issue_drain = (state_q == ST_DRAIN) && credit && !gap_q && (queue_count_q != '0);
  assign issue_flush = (state_q == ST_FLUSH) && credit && !gap_q;
  assign issue_step = issue_pixel || issue_drain;
  assign reader_reset = issue_flush || issue_cut;
  assign emit = issue_flush || (issue_step && ((col_q != '0) ? line_ge_q[1] : line_ge_q[2]));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (take_even) begin
          state_d = ST_FRAME;
        end
      end
      ST_FRAME: begin
        if (issue_cut) begin
          state_d = ST_IDLE;
        end else if (issue_pixel && row_end && (line_q == last_line_q)) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (issue_drain && row_end && drain_second_q) begin
          state_d = ST_FLUSH;
        end
      end
      ST_FLUSH: begin
        if (issue_flush) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  assign pixel_in = pixel_of(res_denoise_result);

  always_ff @(posedge clk) begin
    if (take_even) begin
      even_q <= pixel_in;
    end
  end

  // new column, rows above the frame and the drain rows read as padding
  assign word_head = queue_q[0];

  always_comb begin
    column_new = '0;
    for (int row = 0; row < 4; row++) begin
      for (int side = 0; side < 2; side++) begin
        column_new.rows[row][side] = line_ge_q[3-row] ? word_head.rows[row][side] : OUTSIDE;
      end
    end
    column_new.bg = word_head.bg[0];
    if (issue_pixel) begin
      column_new.rows[4][0] = '{pad: even_q.pad, luma: even_q.luma, chroma: even_q.chroma};
      column_new.rows[4][1] = '{pad: pixel_in.pad, luma: pixel_in.luma, chroma: pixel_in.chroma};
    end else begin
      column_new.rows[4] = {OUTSIDE, OUTSIDE};
    end
    word_back.rows = column_new.rows[4:1];
    word_back.bg = '0;
    word_back.bg[0] = word_head.bg[1];
  end

  always_comb begin
    job_d = '0;
    if (issue_cut) begin
      job_d.cut = 1'b1;
    end else if (issue_flush || (col_q == '0)) begin
      job_d.x = {last_col_q[COORD_W-2:0], 1'b0};
      job_d.line = line_q - COORD_W'(3);
      job_d.cols = {column_left_q, column_right_q, COLUMN_OUTSIDE};
    end else begin
      job_d.x = {col_q[COORD_W-2:0] - 1'b1, 1'b0};
      job_d.line = line_q - COORD_W'(2);
      job_d.cols = {column_left_q, column_right_q, column_new};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      running_q <= 1'b0;
      even_valid_q <= 1'b0;
      col_q <= '0;
      line_q <= '0;
      line_ge_q <= '0;
      drain_second_q <= 1'b0;
      gap_q <= 1'b0;
      pending_q <= '0;
      credit_q <= 1'b0;
    end else begin
      state_q <= state_d;
      credit_q <= (32'(delay_count) + 32'(pending_q) + 4) <= DELAY_DEPTH;
      running_q <= 1'b1;
      gap_q <= issue_step || issue_cut || issue_flush;
      if (take_even || issue_pixel || issue_cut) begin
        even_valid_q <= take_even;
      end
      if (reader_reset) begin
        col_q <= '0;
        line_q <= '0;
        line_ge_q <= '0;
        drain_second_q <= 1'b0;
      end else if (issue_step) begin
        col_q <= row_end ? '0 : col_q + 1'b1;
        if (row_end) begin
          line_q <= line_q + 1'b1;
          line_ge_q <= {line_ge_q[2:0], 1'b1};
          drain_second_q <= (state_q == ST_DRAIN);
        end
      end
      pending_q <= pending_q + (emit ? PENDING_W'(2) : '0) + PENDING_W'(issue_cut)
          - PENDING_W'(window_delay_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_step) begin
      column_left_q  <= (col_q == '0) ? COLUMN_OUTSIDE : column_right_q;
      column_right_q <= column_new;
    end
  end

  // line buffer reads, writes take the port first
  assign rd_req = !wr_valid_q && !reader_reset
      && ((queue_count_q == 2'd0) || ((queue_count_q == 2'd1) && !rd_inflight_q));
  assign queue_pop = issue_step;
  assign queue_push = rd_inflight_q && !reader_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word_q <= '0;
      rd_inflight_q <= 1'b0;
      queue_count_q <= '0;
    end else begin
      rd_inflight_q <= rd_req;
      if (reader_reset) begin
        rd_word_q <= '0;
        queue_count_q <= '0;
      end else begin
        if (rd_req) begin
          rd_word_q <= (COORD_W'(rd_word_q) >= last_col_q) ? '0 : rd_word_q + 1'b1;
        end
        queue_count_q <= queue_count_q - 2'(queue_pop) + 2'(queue_push);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_q[0] <= queue_q[1];
    end
    if (queue_push) begin
      if ((queue_count_q == 2'd0) || ((queue_count_q == 2'd1) && queue_pop)) begin
        queue_q[0] <= ram_rdata;
      end else begin
        queue_q[1] <= ram_rdata;
      end
    end
  end

  assign ram_req   = wr_valid_q || rd_req;
  assign ram_write = wr_valid_q;
  assign ram_addr  = wr_valid_q ? wr_addr_q : rd_word_q;

  egb_ram_1p #(
      .WIDTH(WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_lines (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(wr_word_q),
      .rdata(ram_rdata)
  );

  // background lanes, both pixels of the pair side by side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_valid_q <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      bg_valid_q <= {bg_valid_q[BG_STAGES-1:1], issue_step};
      wr_valid_q <= bg_valid_q[BG_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_step) begin
      bg_step_q[0].write <= 1'b1;
      bg_step_q[0].addr  <= ADDR_W'(col_q);
      bg_step_q[0].word  <= word_back;
      bg_step_q[0].pix   <= '0;
      if (issue_pixel) begin
        bg_step_q[0].pix <= {pixel_in, even_q};
      end
    end
    for (int stage = 1; stage < BG_STAGES; stage++) begin
      if (bg_valid_q[stage]) begin
        bg_step_q[stage] <= bg_step_q[stage-1];
      end
    end
  end

  // stage 1: trust of each pixel, full near the rank-0 mean whatever the match
  always_ff @(posedge clk) begin
    if (bg_valid_q[1]) begin
      for (int side = 0; side < 2; side++) begin
        elig2_q[side] <= !bg_step_q[0].pix[side].pad
            && (bg_step_q[0].pix[side].matched || bg_step_q[0].pix[side].near_rank0);
        if (bg_step_q[0].pix[side].near_rank0) begin
          trust2_q[side] <= Q8_ONE;
        end else if (bg_step_q[0].pix[side].matched) begin
          trust2_q[side] <= bg_step_q[0].pix[side].confidence[7] ? Q8_ONE
              : {bg_step_q[0].pix[side].confidence, 1'b0};
        end else begin
          trust2_q[side] <= '0;
        end
      end
    end
  end

  // stage 2: luma weights, lower trust of the pair
  always_ff @(posedge clk) begin
    if (bg_valid_q[2]) begin
      elig3_q <= elig2_q;
      for (int side = 0; side < 2; side++) begin
        weight3_q[side] <= Q16_W'(strength_q * trust2_q[side]);
      end
      trust_min3_q <= (trust2_q[1] < trust2_q[0]) ? trust2_q[1] : trust2_q[0];
    end
  end

  // stage 3: complements, chroma weight
  always_ff @(posedge clk) begin
    if (bg_valid_q[3]) begin
      elig4_q   <= elig3_q;
      weight4_q <= weight3_q;
      for (int side = 0; side < 2; side++) begin
        weight_inv4_q[side] <= Q16_ONE - weight3_q[side];
      end
      chroma_weight4_q <= color_q ? Q16_W'(strength_q * trust_min3_q) : '0;
    end
  end

  // stage 4: luma products, chroma complement
  always_ff @(posedge clk) begin
    if (bg_valid_q[4]) begin
      elig5_q <= elig4_q;
      for (int side = 0; side < 2; side++) begin
        luma_own5_q[side]  <= {bg_step_q[3].pix[side].luma, 2'b00} * weight_inv4_q[side];
        luma_mean5_q[side] <= bg_step_q[3].pix[side].target * weight4_q[side];
      end
      chroma_weight5_q <= chroma_weight4_q;
      chroma_weight_inv5_q <= Q16_ONE - chroma_weight4_q;
    end
  end

  // stage 5: luma sums, chroma products
  always_ff @(posedge clk) begin
    if (bg_valid_q[5]) begin
      elig6_q <= elig5_q;
      for (int side = 0; side < 2; side++) begin
        luma_sum6_q[side] <= luma_own5_q[side] + luma_mean5_q[side];
        chroma_own6_q[side] <= {bg_step_q[4].pix[side].chroma, 2'b00} * chroma_weight_inv5_q;
        chroma_mean6_q[side] <= bg_step_q[4].pix[side].chroma_mean * chroma_weight5_q;
      end
    end
  end

  // stage 6: luma rounding, chroma sums
  always_ff @(posedge clk) begin
    if (bg_valid_q[6]) begin
      elig7_q <= elig6_q;
      for (int side = 0; side < 2; side++) begin
        luma_bg7_q[side] <= (PIX_W + 1)'(rne(RNE_W'(luma_sum6_q[side]), 18));
        chroma_sum7_q[side] <= chroma_own6_q[side] + chroma_mean6_q[side];
      end
    end
  end

  // stage 7: chroma rounding
  always_ff @(posedge clk) begin
    if (bg_valid_q[7]) begin
      elig8_q <= elig7_q;
      luma_bg8_q <= luma_bg7_q;
      for (int side = 0; side < 2; side++) begin
        chroma_bg8_q[side] <= (PIX_W + 1)'(rne(RNE_W'(chroma_sum7_q[side]), 18));
      end
    end
  end

  // stage 8: saturation and the line buffer write
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      bg_new[side].elig   = elig8_q[side];
      bg_new[side].luma   = luma_bg8_q[side][PIX_W] ? PIX_MAX : luma_bg8_q[side][PIX_W-1:0];
      bg_new[side].chroma = chroma_bg8_q[side][PIX_W] ? PIX_MAX : chroma_bg8_q[side][PIX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (bg_valid_q[BG_STAGES]) begin
      wr_addr_q <= bg_step_q[BG_STAGES-1].addr;
      wr_word_q <= bg_step_q[BG_STAGES-1].word;
      wr_word_q.bg[1] <= bg_new;
    end
  end

  // pair of centers to two pixels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      job_phase_q <= 1'b0;
    end else if (emit || issue_cut) begin
      job_valid_q <= 1'b1;
      job_phase_q <= 1'b0;
    end else if (job_valid_q) begin
      job_valid_q <= !job_phase_q && !job_q.cut;
      job_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (emit || issue_cut) begin
      job_q <= job_d;
    end
  end

  egb_denoise_filter u_filter (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .window_filter_valid       (job_valid_q),
      .window_filter_phase       (job_phase_q),
      .window_filter_job         (job_q),
      .window_filter_color       (color_q),
      .window_filter_strength    (strength_q),
      .window_filter_strength_inv(strength_inv_q),
      .window_filter_thresh      (thresh_q),
      .filter_delay_valid        (window_delay_valid),
      .filter_delay_cand         (window_delay_cand),
      .filter_delay_x            (window_delay_x),
      .filter_delay_line         (window_delay_line),
      .filter_window_busy        (filter_window_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_empty_q <= 1'b1;
    end else begin
      pipe_empty_q <= !filter_window_busy && !job_valid_q && (bg_valid_q == '0)
          && !(emit || issue_cut || issue_step);
    end
  end

  assign window_idle = (state_q == ST_IDLE) && !even_valid_q && pipe_empty_q && (pending_q == '0);

endmodule

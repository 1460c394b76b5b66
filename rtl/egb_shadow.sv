module egb_shadow
  import egb_pkg::*;
  import egb_shadow_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH
    /* verilator lint_on VARHIDDEN */
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              res_shadow_valid,
    output logic              shadow_res_ready,
    input  egb_result_t       res_shadow_result,
    // only the frame settings of the classifier are taken
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_snap_t   [1:0] eng_snap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              shadow_morph_valid,
    input  logic              morph_shadow_ready,
    output egb_class_t        shadow_morph_pix,
    output logic              shadow_idle
);

  localparam int unsigned RAM_DEPTH = (MAX_WIDTH + WORD_PIX - 1) / WORD_PIX;
  localparam int unsigned ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAGES = 8;
  localparam logic [WORD_POS_W-1:0] WORD_POS_LAST = WORD_POS_W'(WORD_PIX - 1);
  localparam logic [COORD_W-1:0] WORD_LAST_COL = COORD_W'(WORD_PIX - 1);
  localparam egb_shadow_col_t COL_OUTSIDE = '{chroma_ok: 1'b1, default: '0};
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FRAME,
    ST_DRAIN,
    ST_FLUSH
  } state_e;

  // one step of the window, issued per input pixel or per pixel of the drain
  typedef struct packed {
    egb_shadow_pos_t  pos;
    logic             first;
    egb_shadow_wr_t   wr;
    logic [PIX_W-1:0] bottom_luma;
    logic [MU_W-1:0]  bottom_mu;
    logic             bottom_fg;
    logic             bottom_pad;
    logic [PIX_W-1:0] bottom_chroma;
    logic [MU_W-1:0]  bottom_cmu;
    egb_shadow_cell_t lines;
  } step_t;

  // frame settings, copied from the snapshot as a beat enters the skid buffer
  typedef struct packed {
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
    logic               color;
    logic               enable;
    logic [7:0]         ratio_lo;
    logic [7:0]         ratio_hi;
    logic [7:0]         chroma_limit;
  } settings_t;

  typedef struct packed {
    settings_t   settings;
    egb_result_t result;
  } in_entry_t;

  // center pixel after the window columns
  typedef struct packed {
    egb_shadow_pos_t pos;
    logic            fg;
    logic            pad;
    logic            pair_ok;
  } center_t;

  // input skid buffer
  logic in_valid;
  logic in_ready;
  // position fields are counted here and the remaining result fields are not used
  /* verilator lint_off UNUSEDSIGNAL */
  egb_result_t in_result;
  /* verilator lint_on UNUSEDSIGNAL */
  settings_t in_settings;
  /* verilator lint_off UNUSEDSIGNAL */
  egb_cfg_t push_cfg;  // only the classifier's own settings are read
  /* verilator lint_on UNUSEDSIGNAL */
  in_entry_t in_push;
  in_entry_t in_head;
  logic [SKID_COUNT_W-1:0] in_count;

  // frame settings
  logic [COORD_W-1:0] last_x_q;
  logic [COORD_W-1:0] last_line_q;
  logic parity_q;
  logic color_q;
  logic enable_q;
  logic [7:0] ratio_lo_q;
  logic [7:0] ratio_hi_q;
  logic [7:0] chroma_limit_q;

  // issue
  state_e state_q;
  state_e state_d;
  logic [COORD_W-1:0] col_q;
  logic [COORD_W-1:0] col_prev_q;
  logic [COORD_W-1:0] line_q;
  logic [COORD_W-1:0] line_prev_q;
  logic [COORD_W-1:0] line_prev2_q;
  logic line_ge1_q;
  logic line_ge2_q;
  logic [WORD_POS_W-1:0] pos_q;
  logic [COORD_W-1:0] word_q;
  logic [OUT_COUNT_W-1:0] pending_q;
  logic credit;
  logic pipe_empty_q;
  logic in_pixel_ok;
  logic in_cut_ok;
  logic issue_pixel;
  logic issue_cut;
  logic issue_drain;
  logic issue_flush;
  logic issue_step;
  logic issue_output;
  logic frame_start;
  logic row_end;
  logic word_end;
  logic reader_reset;
  step_t step_d;
  egb_shadow_cell_t word_cell;

  // line buffer reads, a queue of two words ahead of the issue
  logic [ADDR_W-1:0] rd_word_q;
  logic [COORD_W-1:0] rd_col_end_q;
  logic rd_wrap;
  logic rd_inflight_q;
  logic rd_req;
  logic [1:0] queue_count_q;
  logic queue_pop;
  logic queue_push;
  egb_shadow_cell_t [WORD_PIX-1:0] queue_q[2];

  // line buffer writes
  logic wr_valid_q;
  logic [ADDR_W-1:0] wr_addr_q;
  egb_shadow_cell_t [WORD_PIX-1:0] wr_word_q;
  egb_shadow_cell_t wr_cell;
  logic ram_req;
  logic [ADDR_W-1:0] ram_addr;
  egb_shadow_cell_t [WORD_PIX-1:0] ram_rdata;

  // pipeline
  logic [STAGES:1] valid_q;
  step_t step1_q;
  step_t step2_q;
  // the chroma inputs are spent by stage 3, and the outer columns give only their sums
  /* verilator lint_off UNUSEDSIGNAL */
  step_t step3_q;
  logic signed [DIFF_W-1:0] chroma_scaled1;
  logic signed [DIFF_W-1:0] channel_mean1;
  logic [PIX_W:0] part_luma2_q;
  logic [MU_W:0] part_mu2_q;
  logic signed [DIFF_W-1:0] diff2_q;
  logic [COL_LUMA_W-1:0] col_luma3_q;
  logic [COL_MU_W-1:0] col_mu3_q;
  logic [DIFF_W-2:0] dist3_q;
  egb_shadow_col_t col3;
  logic bottom_chroma_ok3;
  egb_shadow_col_t hold2_q;
  egb_shadow_col_t hold1_q;
  egb_shadow_col_t win2_4_q;
  egb_shadow_col_t win1_4_q;
  egb_shadow_col_t win0_4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  egb_shadow_pos_t pos4_q;
  center_t center5_q;
  logic [COL_LUMA_W:0] pair_luma5_q;
  logic [COL_MU_W:0] pair_mu5_q;
  logic [COL_LUMA_W-1:0] right_luma5_q;
  logic [COL_MU_W-1:0] right_mu5_q;
  center_t center6_q;
  logic [SUM_LUMA_W-1:0] sum_luma6_q;
  logic [SUM_MU_W-1:0] sum_mu6_q;
  center_t center7_q;
  logic [PRODUCT_W-1:0] luma_scaled7_q;
  logic [PRODUCT_W-1:0] bound_lo7_q;
  logic [PRODUCT_W-1:0] bound_hi7_q;
  center_t center8_q;
  logic above_lo8_q;
  logic below_hi8_q;

  // output
  logic out_push;
  // the credit count keeps the queue from filling, the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  egb_class_t out_pix;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_take;

  // input skid buffer, so the ready toward the chain entry leaves the count flops
  assign push_cfg = eng_snap[res_shadow_result.parity].cfg;
  assign in_push = '{
          settings: '{
              width: push_cfg.width,
              height: push_cfg.height,
              color: push_cfg.color,
              enable: push_cfg.shadow_en,
              ratio_lo: push_cfg.shadow_lo,
              ratio_hi: push_cfg.shadow_hi,
              chroma_limit: push_cfg.shadow_chroma
          },
          result: res_shadow_result
      };

  egb_fifo #(
      .WIDTH($bits(in_entry_t)),
      .DEPTH(SKID_DEPTH)
  ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(res_shadow_valid),
      .push_ready(shadow_res_ready),
      .push_data (in_push),
      .pop_valid (in_valid),
      .pop_ready (in_ready),
      .pop_data  (in_head),
      .count     (in_count)
  );

  assign in_result = in_head.result;
  assign in_settings = in_head.settings;

  // issue conditions
  assign credit = (pending_q < OUT_COUNT_W'(OUT_DEPTH));
  assign in_pixel_ok = credit && (queue_count_q != '0)
      && ((state_q == ST_FRAME) || ((state_q == ST_IDLE) && pipe_empty_q));
  assign in_cut_ok = credit && ((state_q == ST_FRAME) || (state_q == ST_IDLE));
  assign in_ready = in_result.cut ? in_cut_ok : in_pixel_ok;

  assign issue_pixel = in_valid && !in_result.cut && in_pixel_ok;
  assign issue_cut = in_valid && in_result.cut && in_cut_ok;
  assign issue_drain = (state_q == ST_DRAIN) && credit && (queue_count_q != '0);
  assign issue_flush = (state_q == ST_FLUSH) && credit;
  assign issue_step = issue_pixel || issue_drain;
  assign frame_start = issue_pixel && (state_q == ST_IDLE);
  assign reader_reset = issue_flush || issue_cut;

  assign row_end = (col_q == last_x_q);
  assign word_end = row_end || (pos_q == WORD_POS_LAST);

  always_comb begin
    word_cell = '0;
    for (int pos = 0; pos < WORD_PIX; pos++) begin
      if (pos_q == WORD_POS_W'(pos)) begin
        word_cell = queue_q[0][pos];
      end
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (issue_pixel) begin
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
        if (issue_drain && row_end) begin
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

  // step of the window, the outputs lag the issue by one line and one pixel
  always_comb begin
    step_d = '0;
    if (issue_cut) begin
      step_d.pos.cut = 1'b1;
      step_d.pos.parity = in_result.parity;
    end else begin
      step_d.first = (col_q == '0);
      step_d.pos.parity = frame_start ? in_result.parity : parity_q;
      step_d.pos.emit = (col_q != '0) ? line_ge1_q : line_ge2_q;
      step_d.pos.sof = (col_q != '0) && (col_prev_q == '0) && line_ge1_q && !line_ge2_q;
      step_d.pos.eol = (col_q == '0);
      step_d.pos.eof = issue_flush;
      step_d.pos.x = (col_q != '0) ? col_prev_q : last_x_q;
      step_d.pos.line = (col_q != '0) ? line_prev_q : line_prev2_q;
      step_d.wr.enable = issue_pixel;
      step_d.wr.word_end = word_end;
      step_d.wr.pos = pos_q;
      step_d.wr.word = word_q;
      if (issue_pixel && !in_result.pad) begin
        step_d.bottom_luma = in_result.luma;
        step_d.bottom_mu   = in_result.mu_rank0;
        step_d.bottom_fg   = in_result.fg;
      end
      step_d.bottom_pad = issue_pixel && in_result.pad;
      step_d.bottom_chroma = in_result.chroma;
      step_d.bottom_cmu = col_q[0] ? in_result.cmu_cr : in_result.cmu_cb;
      step_d.lines.chroma_ok = 1'b1;
      if (issue_step && line_ge2_q) begin
        step_d.lines.top_luma = word_cell.top_luma;
        step_d.lines.top_mu   = word_cell.top_mu;
      end
      if (issue_step && line_ge1_q) begin
        step_d.lines.luma = word_cell.luma;
        step_d.lines.mu = word_cell.mu;
        step_d.lines.fg = word_cell.fg;
        step_d.lines.pad = word_cell.pad;
        step_d.lines.chroma_ok = word_cell.chroma_ok;
      end
    end
  end

  assign issue_output = issue_cut || issue_flush || (issue_step && step_d.pos.emit);

  // frame settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_x_q <= COORD_W'(MIN_WIDTH - 1);
      last_line_q <= COORD_W'(MIN_HEIGHT - 1);
      parity_q <= 1'b0;
      color_q <= 1'b0;
      enable_q <= 1'b0;
      ratio_lo_q <= '0;
      ratio_hi_q <= '0;
      chroma_limit_q <= '0;
    end else if (frame_start) begin
      last_x_q <= in_settings.width - 1'b1;
      last_line_q <= in_settings.height - 1'b1;
      parity_q <= in_result.parity;
      color_q <= in_settings.color;
      enable_q <= in_settings.enable;
      ratio_lo_q <= in_settings.ratio_lo;
      ratio_hi_q <= in_settings.ratio_hi;
      chroma_limit_q <= in_settings.chroma_limit;
    end
  end

  // issue counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      col_q <= '0;
      col_prev_q <= '0;
      line_q <= '0;
      line_prev_q <= '0;
      line_prev2_q <= '0;
      line_ge1_q <= 1'b0;
      line_ge2_q <= 1'b0;
      pos_q <= '0;
      word_q <= '0;
      pending_q <= '0;
    end else begin
      state_q <= state_d;
      if (reader_reset || issue_step) begin
        if (reader_reset) begin
          col_q <= '0;
          col_prev_q <= '0;
          line_q <= '0;
          line_prev_q <= '0;
          line_prev2_q <= '0;
          line_ge1_q <= 1'b0;
          line_ge2_q <= 1'b0;
          pos_q <= '0;
          word_q <= '0;
        end else begin
          col_prev_q <= col_q;
          col_q <= row_end ? '0 : col_q + 1'b1;
          pos_q <= word_end ? '0 : pos_q + 1'b1;
          if (row_end) begin
            word_q <= '0;
          end else if (pos_q == WORD_POS_LAST) begin
            word_q <= word_q + 1'b1;
          end
          if (row_end) begin
            line_q <= line_q + 1'b1;
            line_prev_q <= line_q;
            line_prev2_q <= line_prev_q;
            line_ge1_q <= 1'b1;
            line_ge2_q <= line_ge1_q;
          end
        end
      end
      if (issue_output != out_take) begin
        pending_q <= issue_output ? pending_q + 1'b1 : pending_q - 1'b1;
      end
    end
  end

  // line buffer reads, writes take the port first
  assign rd_req = !wr_valid_q && !reader_reset
      && ((queue_count_q == 2'd0) || ((queue_count_q == 2'd1) && !rd_inflight_q));
  assign rd_wrap = (rd_col_end_q >= last_x_q);
  assign queue_pop = issue_step && word_end;
  assign queue_push = rd_inflight_q && !reader_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word_q <= '0;
      rd_col_end_q <= WORD_LAST_COL;
      rd_inflight_q <= 1'b0;
      queue_count_q <= '0;
    end else begin
      rd_inflight_q <= rd_req;
      if (reader_reset) begin
        rd_word_q <= '0;
        rd_col_end_q <= WORD_LAST_COL;
        queue_count_q <= '0;
      end else begin
        if (rd_req) begin
          rd_word_q <= rd_wrap ? '0 : rd_word_q + 1'b1;
          rd_col_end_q <= rd_wrap ? WORD_LAST_COL : rd_col_end_q + COORD_W'(WORD_PIX);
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

  assign ram_req  = wr_valid_q || rd_req;
  assign ram_addr = wr_valid_q ? wr_addr_q : rd_word_q;

  egb_ram_1p #(
      .WIDTH(RAM_WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_lines (
      .clk  (clk),
      .req  (ram_req),
      .write(wr_valid_q),
      .addr (ram_addr),
      .wdata(wr_word_q),
      .rdata(ram_rdata)
  );

  // stage 1: upper two lines, chroma difference
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      pipe_empty_q <= 1'b1;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], issue_step || issue_cut || issue_flush};
      pipe_empty_q <= (valid_q[STAGES-1:1] == '0) && !(issue_step || issue_cut || issue_flush);
    end
  end

  assign chroma_scaled1 = DIFF_W'({step1_q.bottom_chroma, 2'b00});
  assign channel_mean1  = DIFF_W'(step1_q.bottom_cmu);

  always_ff @(posedge clk) begin
    if (issue_step || issue_cut || issue_flush) begin
      step1_q <= step_d;
    end
    if (valid_q[1]) begin
      step2_q <= step1_q;
      part_luma2_q <= step1_q.lines.top_luma + step1_q.lines.luma;
      part_mu2_q <= step1_q.lines.top_mu + step1_q.lines.mu;
      diff2_q <= chroma_scaled1 - channel_mean1;
    end
  end

  // stage 2: column sums, chroma distance
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      step3_q <= step2_q;
      col_luma3_q <= part_luma2_q + COL_LUMA_W'(step2_q.bottom_luma);
      col_mu3_q <= part_mu2_q + COL_MU_W'(step2_q.bottom_mu);
      dist3_q <= diff2_q[DIFF_W-1] ? (DIFF_W - 1)'(-diff2_q) : (DIFF_W - 1)'(diff2_q);
    end
  end

  // stage 3: chroma limit, window columns, line buffer word
  assign bottom_chroma_ok3 = !color_q || step3_q.bottom_pad
      || (dist3_q <= (DIFF_W - 1)'({chroma_limit_q, 2'b00}));
  assign col3 = '{
          luma: col_luma3_q,
          mu: col_mu3_q,
          fg: step3_q.lines.fg,
          pad: step3_q.lines.pad,
          chroma_ok: step3_q.lines.chroma_ok
      };
  assign wr_cell = '{
          top_luma: step3_q.lines.luma,
          top_mu: step3_q.lines.mu,
          luma: step3_q.bottom_luma,
          mu: step3_q.bottom_mu,
          fg: step3_q.bottom_fg,
          pad: step3_q.bottom_pad,
          chroma_ok: bottom_chroma_ok3
      };

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      pos4_q   <= step3_q.pos;
      win2_4_q <= hold2_q;
      win1_4_q <= hold1_q;
      win0_4_q <= step3_q.first ? COL_OUTSIDE : col3;
    end
    if (valid_q[3] && !step3_q.pos.cut) begin
      hold2_q <= step3_q.first ? COL_OUTSIDE : hold1_q;
      hold1_q <= col3;
    end
    if (valid_q[3] && step3_q.wr.enable) begin
      wr_word_q[step3_q.wr.pos] <= wr_cell;
      wr_addr_q <= ADDR_W'(step3_q.wr.word);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= valid_q[3] && step3_q.wr.enable && step3_q.wr.word_end;
    end
  end

  // stage 4: left pair of columns, pair chroma
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      center5_q.pos <= pos4_q;
      center5_q.fg <= win1_4_q.fg;
      center5_q.pad <= win1_4_q.pad;
      center5_q.pair_ok <= win1_4_q.chroma_ok
          && (pos4_q.x[0] ? win2_4_q.chroma_ok : win0_4_q.chroma_ok);
      pair_luma5_q <= win2_4_q.luma + win1_4_q.luma;
      pair_mu5_q <= win2_4_q.mu + win1_4_q.mu;
      right_luma5_q <= win0_4_q.luma;
      right_mu5_q <= win0_4_q.mu;
    end
  end

  // stage 5: window sums
  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      center6_q   <= center5_q;
      sum_luma6_q <= pair_luma5_q + SUM_LUMA_W'(right_luma5_q);
      sum_mu6_q   <= pair_mu5_q + SUM_MU_W'(right_mu5_q);
    end
  end

  // stage 6: ratio bounds
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      center7_q <= center6_q;
      luma_scaled7_q <= {sum_luma6_q, LUMA_SCALE'(0)};
      bound_lo7_q <= ratio_lo_q * sum_mu6_q;
      bound_hi7_q <= ratio_hi_q * sum_mu6_q;
    end
  end

  // stage 7: ratio compares
  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      center8_q   <= center7_q;
      above_lo8_q <= (luma_scaled7_q >= bound_lo7_q);
      below_hi8_q <= (luma_scaled7_q <= bound_hi7_q);
    end
  end

  // stage 8: class
  always_comb begin
    out_pix = '0;
    out_pix.cut = center8_q.pos.cut;
    out_pix.parity = center8_q.pos.parity;
    if (!center8_q.pos.cut) begin
      out_pix.sof = center8_q.pos.sof;
      out_pix.eol = center8_q.pos.eol;
      out_pix.eof = center8_q.pos.eof;
      out_pix.pad = center8_q.pad;
      out_pix.x = center8_q.pos.x;
      out_pix.line = center8_q.pos.line;
      out_pix.fg = center8_q.fg;
      out_pix.shadow = enable_q && center8_q.fg && center8_q.pair_ok && above_lo8_q && below_hi8_q;
    end
  end

  assign out_push = valid_q[8] && (center8_q.pos.emit || center8_q.pos.cut);

  egb_fifo #(
      .WIDTH($bits(egb_class_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_pix),
      .pop_valid (shadow_morph_valid),
      .pop_ready (morph_shadow_ready),
      .pop_data  (shadow_morph_pix),
      .count     (out_count)
  );

  assign out_take = shadow_morph_valid && morph_shadow_ready;

  assign shadow_idle = (in_count == '0) && (state_q == ST_IDLE) && pipe_empty_q && (pending_q == '0) && (out_count == '0);

endmodule

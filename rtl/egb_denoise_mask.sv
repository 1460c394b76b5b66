module egb_denoise_mask
  import egb_pkg::*;
  import egb_denoise_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned PAIR_DEPTH = 8,
    localparam int unsigned PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 mask_denoise_valid,
    output logic                                 denoise_mask_ready,
    // the unit counts lines and frames itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_mask_pix_t                        mask_denoise_pix,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [PAIR_COUNT_W-1:0] pair_count,
    output logic                                 mask_mix_valid,
    output egb_denoise_pair_t                    mask_mix_pair,
    output logic                                 mask_idle
);

  localparam int unsigned WORD_COLS = 16;
  localparam int unsigned COL_SHIFT = 4;
  localparam int unsigned RAM_DEPTH = (MAX_WIDTH + WORD_COLS - 1) / WORD_COLS;
  localparam int unsigned ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned STAGES = 5;
  localparam int unsigned PENDING_W = 4;
  localparam logic [2:0] COL_OUTSIDE = 3'd3;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_FRAME,
    ST_DRAIN,
    ST_FLUSH
  } state_e;

  // background bits of two lines, one word of columns
  typedef struct packed {
    logic [WORD_COLS-1:0] older;
    logic [WORD_COLS-1:0] newer;
  } word_t;

  // one step into the count stages
  typedef struct packed {
    logic               cut;
    logic               emit;
    logic               first;
    logic               sof;
    logic               eol;
    logic               eof;
    logic [COORD_W-1:0] x;
    logic [COORD_W-1:0] line;
    logic               older;
    logic               newer;
    logic               incoming;
  } step_t;

  state_e state_q;
  state_e state_d;
  logic [COORD_W-1:0] col_q;
  logic [COORD_W-1:0] line_q;
  logic [COORD_W-1:0] last_x_q;
  logic [1:0] line_ge_q;
  logic [PENDING_W-1:0] pending_q;
  logic credit;
  logic running_q;
  logic pipe_empty_q;
  logic issue_pixel;
  logic issue_cut;
  logic issue_drain;
  logic issue_flush;
  logic issue_step;
  logic issue_any;
  logic row_end;
  logic word_end;
  logic reader_reset;
  logic in_bg;
  step_t step_d;
  word_t word_head;
  logic [COL_SHIFT-1:0] bit_index;

  // line buffer
  logic [ADDR_W-1:0] rd_word_q;
  logic rd_inflight_q;
  logic rd_req;
  logic [1:0] queue_count_q;
  logic queue_pop;
  logic queue_push;
  word_t queue_q[2];
  logic wr_valid_q;
  logic [ADDR_W-1:0] wr_addr_q;
  word_t wr_word_q;
  logic ram_req;
  logic [ADDR_W-1:0] ram_addr;
  word_t ram_rdata;

  // count stages
  logic [STAGES:1] valid_q;
  step_t step1_q;
  step_t step2_q;
  logic [2:0] count2_q;
  logic [2:0][2:0] history_q;
  logic [1:0] newer_history_q;
  step_t step3_q;
  logic [3:0] left3_q;
  logic [3:0] right3_q;
  logic [1:0] bg3_q;
  step_t step4_q;
  logic [FEATHER_COUNT_W-1:0] count4_q;
  logic [1:0] bg4_q;
  // the line buffer bits of the last stage are spent
  /* verilator lint_off UNUSEDSIGNAL */
  step_t step5_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Q8_W-1:0] feather5_q;
  logic [Q8_W-1:0] feather;
  logic [1:0] bg5_q;

  // issue conditions
  assign credit = (32'(pending_q) + 32'(pair_count) + 1) <= PAIR_DEPTH;
  assign in_bg = (mask_denoise_pix.cls == CLASS_BG);
  assign denoise_mask_ready = running_q && credit && ((state_q == ST_FRAME) || (state_q == ST_IDLE))
      && (mask_denoise_pix.cut || (queue_count_q != '0));

  assign issue_pixel = mask_denoise_valid && denoise_mask_ready && !mask_denoise_pix.cut;
  assign issue_cut = mask_denoise_valid && denoise_mask_ready && mask_denoise_pix.cut;
  assign issue_drain = (state_q == ST_DRAIN) && credit && (queue_count_q != '0);
  assign issue_flush = (state_q == ST_FLUSH) && credit;
  assign issue_step = issue_pixel || issue_drain;
  assign issue_any = issue_step || issue_cut || issue_flush;
  // The width is learned from the first line, so the reader starts over after it.
  assign reader_reset = issue_flush || issue_cut
      || (issue_pixel && mask_denoise_pix.eol && (line_q == '0));

  assign row_end = issue_pixel ? mask_denoise_pix.eol : (col_q == last_x_q);
  assign word_end = row_end || (col_q[COL_SHIFT-1:0] == '1);
  assign bit_index = col_q[COL_SHIFT-1:0];
  assign word_head = queue_q[0];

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
        end else if (issue_pixel && mask_denoise_pix.eof) begin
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

  // a step emits the pair that its column closes
  always_comb begin
    step_d = '0;
    step_d.cut = issue_cut;
    step_d.first = (col_q == '0);
    step_d.x = (col_q == '0) ? last_x_q - 1'b1 : col_q - COORD_W'(2);
    step_d.line = (col_q == '0) ? line_q - COORD_W'(2) : line_q - 1'b1;
    step_d.eol = (col_q == '0);
    step_d.eof = issue_flush;
    step_d.sof = (col_q == COORD_W'(2)) && (line_q == COORD_W'(1));
    step_d.emit = issue_flush || (issue_step
        && ((col_q == '0) ? line_ge_q[1] : (line_ge_q[0] && !col_q[0])));
    step_d.older = line_ge_q[1] ? word_head.older[bit_index] : 1'b1;
    step_d.newer = word_head.newer[bit_index];
    step_d.incoming = issue_pixel ? in_bg : 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      running_q <= 1'b0;
      col_q <= '0;
      line_q <= '0;
      line_ge_q <= '0;
      last_x_q <= COORD_W'(MIN_WIDTH - 1);
      pending_q <= '0;
    end else begin
      state_q   <= state_d;
      running_q <= 1'b1;
      if (issue_pixel && mask_denoise_pix.eol) begin
        last_x_q <= col_q;
      end
      if (issue_flush || issue_cut || issue_step) begin
        if (issue_flush || issue_cut) begin
          col_q <= '0;
          line_q <= '0;
          line_ge_q <= '0;
        end else begin
          col_q <= row_end ? '0 : col_q + 1'b1;
          if (row_end) begin
            line_q <= line_q + 1'b1;
            line_ge_q <= {line_ge_q[0], 1'b1};
          end
        end
      end
      pending_q <= pending_q + PENDING_W'(step_d.emit || issue_cut) - PENDING_W'(mask_mix_valid);
    end
  end

  // line buffer reads, writes take the port first
  assign rd_req = !wr_valid_q && !reader_reset
      && ((queue_count_q == 2'd0) || ((queue_count_q == 2'd1) && !rd_inflight_q));
  assign queue_pop = issue_step && word_end;
  assign queue_push = rd_inflight_q && !reader_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_word_q <= '0;
      rd_inflight_q <= 1'b0;
      queue_count_q <= '0;
      wr_valid_q <= 1'b0;
    end else begin
      rd_inflight_q <= rd_req;
      wr_valid_q <= issue_step && word_end;
      if (reader_reset) begin
        rd_word_q <= '0;
        queue_count_q <= '0;
      end else begin
        if (rd_req) begin
          rd_word_q <= (COORD_W'(rd_word_q) >= (last_x_q >> COL_SHIFT)) ? '0 : rd_word_q + 1'b1;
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
    if (issue_step) begin
      wr_word_q.older[bit_index] <= word_head.newer[bit_index];
      wr_word_q.newer[bit_index] <= step_d.incoming;
      wr_addr_q <= ADDR_W'(col_q >> COL_SHIFT);
    end
  end

  assign ram_req  = wr_valid_q || rd_req;
  assign ram_addr = wr_valid_q ? wr_addr_q : rd_word_q;

  egb_ram_1p #(
      .WIDTH($bits(word_t)),
      .DEPTH(RAM_DEPTH)
  ) u_lines (
      .clk  (clk),
      .req  (ram_req),
      .write(wr_valid_q),
      .addr (ram_addr),
      .wdata(wr_word_q),
      .rdata(ram_rdata)
  );

  // stage 1: column count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      pipe_empty_q <= 1'b1;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], issue_any};
      pipe_empty_q <= (valid_q[STAGES-1:1] == '0) && !issue_any;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_any) begin
      step1_q <= step_d;
    end
  end

  // stage 2: column count
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      step2_q  <= step1_q;
      count2_q <= 3'(step1_q.older) + 3'(step1_q.newer) + 3'(step1_q.incoming);
    end
  end

  // stage 3: halves of the window, the step that starts a line closes the last pair with an
  // outside column
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      step3_q  <= step2_q;
      left3_q  <= 4'(history_q[2]) + 4'(history_q[1]);
      right3_q <= 4'(history_q[0]) + 4'(step2_q.first ? COL_OUTSIDE : count2_q);
      bg3_q    <= newer_history_q;
      if (!step2_q.cut && !step2_q.eof) begin
        history_q[0] <= count2_q;
        history_q[1] <= step2_q.first ? COL_OUTSIDE : history_q[0];
        history_q[2] <= history_q[1];
        newer_history_q <= {newer_history_q[0], step2_q.newer};
      end
    end
  end

  // stage 4: window count
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      step4_q  <= step3_q;
      count4_q <= left3_q + right3_q;
      bg4_q    <= bg3_q;
    end
  end

  // stage 5: feather weight
  egb_denoise_rom_feather u_feather (
      .rom_index(count4_q),
      .rom_value(feather)
  );

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      step5_q <= step4_q;
      feather5_q <= feather;
      bg5_q <= bg4_q;
    end
  end

  always_comb begin
    mask_mix_pair = '0;
    mask_mix_pair.cut = step5_q.cut;
    mask_mix_pair.last_x = last_x_q;
    if (!step5_q.cut) begin
      mask_mix_pair.sof = step5_q.sof;
      mask_mix_pair.eol = step5_q.eol;
      mask_mix_pair.eof = step5_q.eof;
      mask_mix_pair.x = step5_q.x;
      mask_mix_pair.line = step5_q.line;
      mask_mix_pair.bg_even = bg5_q[1];
      mask_mix_pair.bg_odd = bg5_q[0];
      mask_mix_pair.feather = feather5_q;
      mask_mix_pair.feather_inv = Q8_ONE - feather5_q;
    end
  end

  assign mask_mix_valid = valid_q[STAGES] && (step5_q.emit || step5_q.cut);

  assign mask_idle = (state_q == ST_IDLE) && pipe_empty_q && (pending_q == '0);

endmodule

module egb_morph
  import egb_pkg::*;
  import egb_morph_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                cls_morph_valid,
    output logic                morph_cls_ready,
    // the position fields are counted here
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_class_t          cls_morph_pix,
    // only the width and the structuring element size are taken
    input  egb_snap_t     [1:0] eng_snap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                morph_stats_valid,
    input  logic                stats_morph_ready,
    output egb_mask_pix_t       morph_stats_pix,
    output logic                morph_idle
);

  localparam int unsigned PASSES = 4;
  localparam int unsigned RAM_DEPTH = (MAX_WIDTH + WORD_PIX - 1) / WORD_PIX;
  localparam int unsigned ADDR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WORD_W = $bits(egb_morph_word_t);

  // word assembly
  logic in_take;
  logic in_word_done;
  logic in_bit;
  logic in_shadow;
  logic [WORD_PIX-1:0] asm_bits_q;
  logic [WORD_PIX-1:0] asm_bits_d;
  logic [WORD_PIX-1:0] asm_shadow_q;
  logic [WORD_PIX-1:0] asm_shadow_d;
  logic asm_open_q;
  logic frame_size5_q;
  logic [COORD_W-1:0] frame_last_x_q;
  logic [COORD_W-1:0] frame_last_line_q;
  logic pend_valid_q;
  egb_morph_word_t pend_word_q;

  // pass chain, entry 0 is the assembled input
  logic [PASSES:0] pass_valid;
  logic [PASSES:0] pass_ready;
  egb_morph_word_t [PASSES:0] pass_word;
  logic [PASSES-1:0] pass_idle;
  logic [PASSES-1:0] pass_ram_req;
  logic [PASSES-1:0] pass_ram_write;
  logic [ADDR_W-1:0] pass_ram_addr[PASSES];
  logic [LINE_RAM_W-1:0] pass_ram_wdata[PASSES];
  logic [LINE_RAM_W-1:0] pass_ram_rdata[PASSES];

  // output queue and pixel stream
  logic out_pop_valid;
  logic out_pop;
  egb_morph_word_t out_pop_word;
  logic [OUT_COUNT_W-1:0] out_count;
  logic ser_valid_q;
  egb_morph_word_t ser_word_q;
  logic [WORD_SHIFT-1:0] ser_bit_q;
  logic ser_line_end;
  logic ser_word_end;
  logic ser_take;
  logic pix_valid_q;
  egb_mask_pix_t pix_q;
  egb_mask_pix_t pix_d;
  logic pix_free;

  // input beats
  assign in_word_done = cls_morph_pix.cut || cls_morph_pix.eol
      || (cls_morph_pix.x[WORD_SHIFT-1:0] == '1);
  assign morph_cls_ready = !pend_valid_q || pass_ready[0] || !in_word_done;
  assign in_take = cls_morph_valid && morph_cls_ready;
  assign in_bit = cls_morph_pix.fg && !cls_morph_pix.shadow && !cls_morph_pix.pad;
  assign in_shadow = cls_morph_pix.shadow && !cls_morph_pix.pad;

  always_comb begin
    asm_bits_d = (cls_morph_pix.x[WORD_SHIFT-1:0] == '0) ? '0 : asm_bits_q;
    asm_bits_d[cls_morph_pix.x[WORD_SHIFT-1:0]] = in_bit;
    asm_shadow_d = (cls_morph_pix.x[WORD_SHIFT-1:0] == '0) ? '0 : asm_shadow_q;
    asm_shadow_d[cls_morph_pix.x[WORD_SHIFT-1:0]] = in_shadow;
  end

  // frame settings
  always_ff @(posedge clk) begin
    if (in_take && cls_morph_pix.sof) begin
      frame_size5_q <= eng_snap[cls_morph_pix.parity].cfg.morph_5x5;
      frame_last_x_q <= eng_snap[cls_morph_pix.parity].cfg.width - 1'b1;
      frame_last_line_q <= eng_snap[cls_morph_pix.parity].cfg.height - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && !cls_morph_pix.cut) begin
      asm_bits_q   <= asm_bits_d;
      asm_shadow_q <= asm_shadow_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_open_q   <= 1'b0;
      pend_valid_q <= 1'b0;
    end else begin
      if (in_take) begin
        asm_open_q <= !in_word_done;
      end
      if (in_take && in_word_done) begin
        pend_valid_q <= 1'b1;
      end else if (pass_ready[0]) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && in_word_done) begin
      pend_word_q <= '0;
      pend_word_q.cut <= cls_morph_pix.cut;
      pend_word_q.row.parity <= cls_morph_pix.parity;
      if (!cls_morph_pix.cut) begin
        pend_word_q.row.first <= (cls_morph_pix.line == '0);
        pend_word_q.row.last <= (cls_morph_pix.line == frame_last_line_q);
        pend_word_q.row.size5 <= frame_size5_q;
        pend_word_q.row.line <= cls_morph_pix.line;
        pend_word_q.row.last_word <= frame_last_x_q[COORD_W-1:WORD_SHIFT];
        pend_word_q.row.last_bit <= frame_last_x_q[WORD_SHIFT-1:0];
        pend_word_q.word <= cls_morph_pix.x[COORD_W-1:WORD_SHIFT];
        pend_word_q.shadow <= asm_shadow_d;
        pend_word_q.bits <= asm_bits_d;
      end
    end
  end

  assign pass_valid[0] = pend_valid_q;
  assign pass_word[0]  = pend_word_q;

  // erosion, dilation, dilation, erosion
  for (genvar pass = 0; pass < PASSES; pass++) begin : g_pass
    egb_morph_pass #(
        .DILATE   ((pass == 1) || (pass == 2)),
        .RAM_DEPTH(RAM_DEPTH)
    ) u_pass (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pass_valid[pass]),
        .in_ready (pass_ready[pass]),
        .in_word  (pass_word[pass]),
        .out_valid(pass_valid[pass+1]),
        .out_ready(pass_ready[pass+1]),
        .out_word (pass_word[pass+1]),
        .ram_req  (pass_ram_req[pass]),
        .ram_write(pass_ram_write[pass]),
        .ram_addr (pass_ram_addr[pass]),
        .ram_wdata(pass_ram_wdata[pass]),
        .ram_rdata(pass_ram_rdata[pass]),
        .idle     (pass_idle[pass])
    );

    egb_ram_1p #(
        .WIDTH(LINE_RAM_W),
        .DEPTH(RAM_DEPTH)
    ) u_lines (
        .clk  (clk),
        .req  (pass_ram_req[pass]),
        .write(pass_ram_write[pass]),
        .addr (pass_ram_addr[pass]),
        .wdata(pass_ram_wdata[pass]),
        .rdata(pass_ram_rdata[pass])
    );
  end

  // output words
  egb_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pass_valid[PASSES]),
      .push_ready(pass_ready[PASSES]),
      .push_data (pass_word[PASSES]),
      .pop_valid (out_pop_valid),
      .pop_ready (out_pop),
      .pop_data  (out_pop_word),
      .count     (out_count)
  );

  // pixels of the current word
  assign pix_free = !pix_valid_q || stats_morph_ready;
  assign ser_take = ser_valid_q && pix_free;
  assign ser_line_end = (ser_word_q.word == ser_word_q.row.last_word)
      && (ser_bit_q == ser_word_q.row.last_bit);
  assign ser_word_end = ser_word_q.cut || ser_line_end || (ser_bit_q == '1);
  assign out_pop = out_pop_valid && (!ser_valid_q || (ser_take && ser_word_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ser_valid_q <= 1'b0;
      ser_bit_q   <= '0;
    end else begin
      if (out_pop) begin
        ser_valid_q <= 1'b1;
        ser_bit_q   <= '0;
      end else if (ser_take) begin
        ser_valid_q <= !ser_word_end;
        ser_bit_q   <= ser_bit_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_pop) begin
      ser_word_q <= out_pop_word;
    end else if (ser_take) begin
      ser_word_q.shadow <= {1'b0, ser_word_q.shadow[WORD_PIX-1:1]};
      ser_word_q.bits   <= {1'b0, ser_word_q.bits[WORD_PIX-1:1]};
    end
  end

  always_comb begin
    pix_d = '0;
    pix_d.cut = ser_word_q.cut;
    pix_d.parity = ser_word_q.row.parity;
    if (!ser_word_q.cut) begin
      pix_d.sof = ser_word_q.row.first && (ser_word_q.word == '0) && (ser_bit_q == '0);
      pix_d.eol = ser_line_end;
      pix_d.eof = ser_line_end && ser_word_q.row.last;
      pix_d.x = {ser_word_q.word, ser_bit_q};
      pix_d.line = ser_word_q.row.line;
      if (ser_word_q.bits[0]) begin
        pix_d.cls = CLASS_FG;
      end else if (ser_word_q.shadow[0]) begin
        pix_d.cls = CLASS_SHADOW;
      end else begin
        pix_d.cls = CLASS_BG;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_q <= 1'b0;
    end else if (ser_take) begin
      pix_valid_q <= 1'b1;
    end else if (stats_morph_ready) begin
      pix_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ser_take) begin
      pix_q <= pix_d;
    end
  end

  assign morph_stats_valid = pix_valid_q;
  assign morph_stats_pix = pix_q;

  assign morph_idle = !asm_open_q && !pend_valid_q && (&pass_idle) && (out_count == '0)
      && !ser_valid_q && !pix_valid_q;

endmodule

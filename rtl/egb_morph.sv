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
    input  egb_class_t          cls_morph_pix,
    // only the width, the height and the structuring element size are taken
    /* verilator lint_off UNUSEDSIGNAL */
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
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // input skid buffer
  logic in_valid;
  logic in_ready;
  // the position fields are counted here
  /* verilator lint_off UNUSEDSIGNAL */
  egb_class_t in_pix;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SKID_COUNT_W-1:0] in_count;

  // frame settings, copied from the snapshot as a beat enters the skid buffer
  typedef struct packed {
    logic               size5;
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
  } settings_t;

  typedef struct packed {
    settings_t  settings;
    egb_class_t pix;
  } in_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  egb_cfg_t push_cfg;  // only the morphology's own settings are read
  /* verilator lint_on UNUSEDSIGNAL */
  in_entry_t in_push;
  in_entry_t in_head;
  settings_t in_settings;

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

  // input skid buffer, so the ready toward the classifier leaves the count flops
  assign push_cfg = eng_snap[cls_morph_pix.parity].cfg;
  assign in_push = '{
          settings: '{
              size5: push_cfg.morph_5x5,
              width: push_cfg.width,
              height: push_cfg.height
          },
          pix: cls_morph_pix
      };

  egb_fifo #(
      .WIDTH($bits(in_entry_t)),
      .DEPTH(SKID_DEPTH)
  ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cls_morph_valid),
      .push_ready(morph_cls_ready),
      .push_data (in_push),
      .pop_valid (in_valid),
      .pop_ready (in_ready),
      .pop_data  (in_head),
      .count     (in_count)
  );

  assign in_pix = in_head.pix;
  assign in_settings = in_head.settings;

  // input beats
  assign in_word_done = in_pix.cut || in_pix.eol || (in_pix.x[WORD_SHIFT-1:0] == '1);
  assign in_ready = !pend_valid_q || pass_ready[0] || !in_word_done;
  assign in_take = in_valid && in_ready;
  assign in_bit = in_pix.fg && !in_pix.shadow && !in_pix.pad;
  assign in_shadow = in_pix.shadow && !in_pix.pad;

  always_comb begin
    asm_bits_d = (in_pix.x[WORD_SHIFT-1:0] == '0) ? '0 : asm_bits_q;
    asm_bits_d[in_pix.x[WORD_SHIFT-1:0]] = in_bit;
    asm_shadow_d = (in_pix.x[WORD_SHIFT-1:0] == '0) ? '0 : asm_shadow_q;
    asm_shadow_d[in_pix.x[WORD_SHIFT-1:0]] = in_shadow;
  end

  // frame settings
  always_ff @(posedge clk) begin
    if (in_take && in_pix.sof) begin
      frame_size5_q <= in_settings.size5;
      frame_last_x_q <= in_settings.width - 1'b1;
      frame_last_line_q <= in_settings.height - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take && !in_pix.cut) begin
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
      pend_word_q.cut <= in_pix.cut;
      pend_word_q.row.parity <= in_pix.parity;
      if (!in_pix.cut) begin
        pend_word_q.row.first <= (in_pix.line == '0);
        pend_word_q.row.last <= (in_pix.line == frame_last_line_q);
        pend_word_q.row.size5 <= frame_size5_q;
        pend_word_q.row.line <= in_pix.line;
        pend_word_q.row.last_word <= frame_last_x_q[COORD_W-1:WORD_SHIFT];
        pend_word_q.row.last_bit <= frame_last_x_q[WORD_SHIFT-1:0];
        pend_word_q.word <= in_pix.x[COORD_W-1:WORD_SHIFT];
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

  assign morph_idle = (in_count == '0) && !asm_open_q && !pend_valid_q && (&pass_idle) && (out_count == '0)
      && !ser_valid_q && !pix_valid_q;

endmodule

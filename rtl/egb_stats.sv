module egb_stats
  import egb_pkg::*;
  import egb_stats_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              morph_stats_valid,
    output logic                                              stats_morph_ready,
    input  egb_mask_pix_t                                     morph_stats_pix,
    // the snapshot fields other than the configuration are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_snap_t     [              1:0]                 eng_snap,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                              m_axi_mask_awvalid,
    input  logic                                              m_axi_mask_awready,
    output logic          [    MASK_ID_W-1:0]                 m_axi_mask_awid,
    output logic          [  MASK_ADDR_W-1:0]                 m_axi_mask_awaddr,
    output logic          [              7:0]                 m_axi_mask_awlen,
    output logic          [              2:0]                 m_axi_mask_awsize,
    output logic          [              1:0]                 m_axi_mask_awburst,
    output logic                                              m_axi_mask_awlock,
    output logic          [              3:0]                 m_axi_mask_awcache,
    output logic          [              2:0]                 m_axi_mask_awprot,
    output logic          [              3:0]                 m_axi_mask_awqos,
    output logic                                              m_axi_mask_wvalid,
    input  logic                                              m_axi_mask_wready,
    output logic          [  MASK_DATA_W-1:0]                 m_axi_mask_wdata,
    output logic          [MASK_DATA_W/8-1:0]                 m_axi_mask_wstrb,
    output logic                                              m_axi_mask_wlast,
    input  logic                                              m_axi_mask_bvalid,
    output logic                                              m_axi_mask_bready,
    input  logic          [    MASK_ID_W-1:0]                 m_axi_mask_bid,
    input  logic          [              1:0]                 m_axi_mask_bresp,
    output logic                                              stats_regs_zone_valid,
    output logic          [        ZONES-1:0][ZONE_REG_W-1:0] stats_regs_zone_count,
    output logic          [   ZONE_REG_W-1:0]                 stats_regs_zone_frame,
    output logic                                              stats_regs_mask_error,
    output logic                                              stats_gate_start,
    input  logic                                              wb_stats_closed,
    output logic                                              stats_fc_closed
);

  localparam int unsigned TILE_COLS = (MAX_WIDTH + TILE_SIZE - 1) / TILE_SIZE;
  localparam int unsigned TILE_COL_W = COORD_W - TILE_SHIFT;
  localparam int unsigned ENTRY_SHIFT = $clog2(TILE_PER_WORD);
  localparam int unsigned SLOT_W = $clog2(MASK_PIX_PER_WORD);
  localparam int unsigned STRIDE_W = 16 - $clog2(MASK_WORD_BYTES);
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // input stage
  logic in_valid;
  egb_mask_pix_t in_pix;
  // only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SKID_COUNT_W-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic move;
  logic pix_move;
  // only the bases, the stride and the zones are read
  /* verilator lint_off UNUSEDSIGNAL */
  egb_cfg_t in_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // frame settings
  logic [MASK_WORD_ADDR_W-1:0] mask_base;
  logic [MASK_WORD_ADDR_W-1:0] tile_base;
  logic [STRIDE_W-1:0] stride_q;
  egb_zone_t [ZONES-1:0] zone_q;

  // mask packing
  logic [SLOT_W-1:0] slot;
  logic [MASK_DATA_W-1:0] acc_q;
  logic [MASK_DATA_W-1:0] acc_next;
  logic [MASK_WORD_ADDR_W-1:0] word_addr_q;
  logic [MASK_WORD_ADDR_W-1:0] line_addr_q;
  logic [MASK_WORD_ADDR_W-1:0] line_addr_next;
  logic line_open_q;
  logic acc_open_q;
  logic frame_open_q;
  logic wants_word;
  logic fg;

  // tile rows
  logic [TILE_COLS-1:0][TILE_COUNT_W-1:0] tile_q;
  logic [TILE_COL_W-1:0] tile_col;
  logic tile_row_open_q;
  logic tile_row_end;
  logic tile_rows_q;
  logic tile_mark_q;
  logic [TILE_WORD_W-1:0] tile_word_q;
  logic [MASK_WORD_ADDR_W-1:0] tile_row_addr_q;
  logic tile_busy;
  logic tile_block;
  logic tile_push;
  logic [MASK_DATA_W-1:0] tile_data;

  // mask writer
  logic stats_mw_valid;
  logic mw_stats_ready;
  egb_mask_word_t stats_mw_word;
  logic mw_stats_frame_done;
  logic mw_stats_error;

  // frame completion
  logic [PENDING_W-1:0] wb_pending_q;
  logic [PENDING_W-1:0] mw_pending_q;
  logic closed;

  // input stage
  // A beat waits here until its word can be queued and the tile row it counts
  // into is no longer being written out. The stage is a two-entry skid buffer,
  // so the ready toward the mask fork leaves the count flops.
  egb_fifo #(
      .WIDTH($bits(egb_mask_pix_t)),
      .DEPTH(SKID_DEPTH)
  ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(morph_stats_valid),
      .push_ready(stats_morph_ready),
      .push_data (morph_stats_pix),
      .pop_valid (in_valid),
      .pop_ready (move),
      .pop_data  (in_pix),
      .count     (in_count)
  );

  assign slot = in_pix.x[SLOT_W-1:0];
  assign tile_col = in_pix.x[COORD_W-1:TILE_SHIFT];
  assign fg = (in_pix.cls == CLASS_FG);
  assign wants_word = in_pix.cut ? line_open_q : (in_pix.eol || (slot == '1));
  assign tile_block = tile_busy && (in_pix.cut || in_pix.sof || in_pix.eol ||
      (tile_col[TILE_COL_W-1:ENTRY_SHIFT] >= tile_word_q));
  assign move = in_valid && !tile_block && (!wants_word || (mw_stats_ready && !tile_busy));
  assign pix_move = move && !in_pix.cut;

  // frame settings, taken with the first pixel
  assign in_cfg = eng_snap[in_pix.parity].cfg;
  assign mask_base = in_pix.parity ? in_cfg.mask_base1[MASK_ADDR_W-1-:MASK_WORD_ADDR_W] :
      in_cfg.mask_base0[MASK_ADDR_W-1-:MASK_WORD_ADDR_W];
  assign tile_base = in_pix.parity ? in_cfg.tile_base1[MASK_ADDR_W-1-:MASK_WORD_ADDR_W] :
      in_cfg.tile_base0[MASK_ADDR_W-1-:MASK_WORD_ADDR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stride_q <= '0;
      zone_q   <= '0;
    end else if (pix_move && in_pix.sof) begin
      stride_q <= in_cfg.mask_stride[15-:STRIDE_W];
      zone_q   <= in_cfg.zone;
    end
  end

  // mask packing
  always_comb begin
    acc_next = in_pix.sof ? '0 : acc_q;
    acc_next[CLASS_W*slot+:CLASS_W] = in_pix.cls;
  end

  assign line_addr_next = line_addr_q + MASK_WORD_ADDR_W'(stride_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      word_addr_q <= '0;
      line_addr_q <= '0;
      line_open_q <= 1'b0;
      acc_open_q <= 1'b0;
    end else if (move) begin
      acc_q <= (in_pix.cut || wants_word) ? '0 : acc_next;
      line_open_q <= !in_pix.cut && !in_pix.eol;
      acc_open_q <= !in_pix.cut && !wants_word;
      if (pix_move && in_pix.sof) begin
        word_addr_q <= mask_base;
        line_addr_q <= mask_base;
      end else if (pix_move && in_pix.eol) begin
        word_addr_q <= line_addr_next;
        line_addr_q <= line_addr_next;
      end else if (pix_move && wants_word) begin
        word_addr_q <= word_addr_q + 1'b1;
      end
    end
  end

  // tile counts
  // Entries of a row are cleared as their word is queued. A pixel of the next
  // row waits while its entry still belongs to the row being written.
  always_comb begin
    tile_data = '0;
    for (int e = 0; e < TILE_PER_WORD; e++) begin
      for (int c = 0; c < TILE_COLS; c++) begin
        if (c == TILE_PER_WORD * int'(tile_word_q) + e) begin
          tile_data[TILE_ENTRY_W*e+:TILE_ENTRY_W] = TILE_ENTRY_W'(tile_q[c]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_q <= '0;
    end else begin
      for (int c = 0; c < TILE_COLS; c++) begin
        if (tile_push && tile_rows_q && (c / TILE_PER_WORD == int'(tile_word_q))) begin
          tile_q[c] <= '0;
        end else if (pix_move && fg && (int'(tile_col) == c)) begin
          tile_q[c] <= tile_q[c] + 1'b1;
        end
      end
    end
  end

  // tile row and frame end sequencing
  assign tile_row_end = in_pix.cut ? tile_row_open_q :
      (in_pix.eol && (in_pix.eof || (in_pix.line[TILE_SHIFT-1:0] == '1)));
  assign tile_busy = tile_rows_q || tile_mark_q;
  assign tile_push = tile_busy && mw_stats_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_row_open_q <= 1'b0;
      tile_rows_q <= 1'b0;
      tile_mark_q <= 1'b0;
      tile_word_q <= '0;
      tile_row_addr_q <= '0;
    end else begin
      // a beat that starts the sequence is never taken while it runs
      if (tile_push) begin
        if (tile_rows_q) begin
          tile_word_q <= tile_word_q + 1'b1;
          if (tile_word_q == '1) begin
            tile_rows_q <= 1'b0;
            tile_row_addr_q <= tile_row_addr_q + MASK_WORD_ADDR_W'(TILE_ROW_WORDS);
          end
        end else begin
          tile_mark_q <= 1'b0;
        end
      end

      if (move) begin
        tile_row_open_q <= !tile_row_end && !in_pix.cut;
        if (tile_row_end || in_pix.cut) begin
          tile_rows_q <= tile_row_end;
          tile_mark_q <= in_pix.cut || in_pix.eof;
          tile_word_q <= '0;
        end
        if (pix_move && in_pix.sof) begin
          tile_row_addr_q <= tile_base;
        end
      end
    end
  end

  // words toward the writer, a tile row or marker ahead of any pixel
  always_comb begin
    stats_mw_word = '0;
    if (tile_busy) begin
      stats_mw_valid = 1'b1;
      stats_mw_word.marker = !tile_rows_q;
      stats_mw_word.last = (tile_word_q == '1);
      stats_mw_word.addr = tile_row_addr_q + MASK_WORD_ADDR_W'(tile_word_q);
      stats_mw_word.data = tile_data;
    end else begin
      // a cut right after a full word only closes the line's open burst
      stats_mw_valid = move && wants_word;
      stats_mw_word.flush = in_pix.cut && !acc_open_q;
      stats_mw_word.last = in_pix.cut || in_pix.eol;
      stats_mw_word.addr = word_addr_q;
      stats_mw_word.data = in_pix.cut ? acc_q : acc_next;
    end
  end

  egb_mask_writer u_mask_writer (
      .clk                (clk),
      .rst_n              (rst_n),
      .stats_mw_valid     (stats_mw_valid),
      .mw_stats_ready     (mw_stats_ready),
      .stats_mw_word      (stats_mw_word),
      .mw_stats_frame_done(mw_stats_frame_done),
      .mw_stats_error     (mw_stats_error),
      .m_axi_mask_awvalid (m_axi_mask_awvalid),
      .m_axi_mask_awready (m_axi_mask_awready),
      .m_axi_mask_awid    (m_axi_mask_awid),
      .m_axi_mask_awaddr  (m_axi_mask_awaddr),
      .m_axi_mask_awlen   (m_axi_mask_awlen),
      .m_axi_mask_awsize  (m_axi_mask_awsize),
      .m_axi_mask_awburst (m_axi_mask_awburst),
      .m_axi_mask_awlock  (m_axi_mask_awlock),
      .m_axi_mask_awcache (m_axi_mask_awcache),
      .m_axi_mask_awprot  (m_axi_mask_awprot),
      .m_axi_mask_awqos   (m_axi_mask_awqos),
      .m_axi_mask_wvalid  (m_axi_mask_wvalid),
      .m_axi_mask_wready  (m_axi_mask_wready),
      .m_axi_mask_wdata   (m_axi_mask_wdata),
      .m_axi_mask_wstrb   (m_axi_mask_wstrb),
      .m_axi_mask_wlast   (m_axi_mask_wlast),
      .m_axi_mask_bvalid  (m_axi_mask_bvalid),
      .m_axi_mask_bready  (m_axi_mask_bready),
      .m_axi_mask_bid     (m_axi_mask_bid),
      .m_axi_mask_bresp   (m_axi_mask_bresp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_regs_mask_error <= 1'b0;
    end else begin
      stats_regs_mask_error <= mw_stats_error;
    end
  end

  // first beat of every frame, for the snapshot hold at the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      stats_gate_start <= 1'b0;
    end else begin
      stats_gate_start <= move && (in_pix.sof || (in_pix.cut && !frame_open_q));
      if (move) begin
        frame_open_q <= !in_pix.cut && !in_pix.eof;
      end
    end
  end

  // zone counts
  egb_stats_zone u_zone (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pix_valid            (pix_move),
      .pix_sof              (in_pix.sof),
      .pix_eof              (in_pix.eof),
      .pix_fg               (fg),
      .pix_x                (in_pix.x),
      .pix_line             (in_pix.line),
      .zone                 (zone_q),
      .stats_regs_zone_valid(stats_regs_zone_valid),
      .stats_regs_zone_count(stats_regs_zone_count),
      .stats_regs_zone_frame(stats_regs_zone_frame)
  );

  // frame completion, joined with the writeback's closure of the same frame
  assign closed = ((wb_pending_q != '0) || wb_stats_closed) &&
      ((mw_pending_q != '0) || mw_stats_frame_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_pending_q <= '0;
      mw_pending_q <= '0;
      stats_fc_closed <= 1'b0;
    end else begin
      if (wb_stats_closed != closed) begin
        wb_pending_q <= wb_stats_closed ? wb_pending_q + 1'b1 : wb_pending_q - 1'b1;
      end
      if (mw_stats_frame_done != closed) begin
        mw_pending_q <= mw_stats_frame_done ? mw_pending_q + 1'b1 : mw_pending_q - 1'b1;
      end
      stats_fc_closed <= closed;
    end
  end

endmodule

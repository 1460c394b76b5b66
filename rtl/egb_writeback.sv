module egb_writeback
  import egb_pkg::*;
#(
    parameter int unsigned WB_CREDITS = 64,
    parameter int unsigned BUF_WORDS  = 64,
    parameter int unsigned WRITES_MAX = 16,
    parameter int unsigned AWQ_DEPTH  = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic              eng_wb_valid,
    input  egb_wb_rec_t       eng_wb_rec,
    output logic              wb_eng_credit,
    input  egb_snap_t   [1:0] eng_snap,

    output egb_fence_t     wb_fetch_fence,
    output logic           wb_fc_line_valid,
    output egb_line_done_t wb_fc_line,
    output logic           wb_fc_closed,
    output logic           wb_regs_write_error,

    output logic                    m_axi_model_awvalid,
    input  logic                    m_axi_model_awready,
    output logic [  MODEL_ID_W-1:0] m_axi_model_awid,
    output logic [MODEL_ADDR_W-1:0] m_axi_model_awaddr,
    output logic [             7:0] m_axi_model_awlen,
    output logic [             2:0] m_axi_model_awsize,
    output logic [             1:0] m_axi_model_awburst,
    output logic                    m_axi_model_awlock,
    output logic [             3:0] m_axi_model_awcache,
    output logic [             2:0] m_axi_model_awprot,
    output logic [             3:0] m_axi_model_awqos,

    output logic                        m_axi_model_wvalid,
    input  logic                        m_axi_model_wready,
    output logic [    MODEL_DATA_W-1:0] m_axi_model_wdata,
    output logic [MODEL_BEAT_BYTES-1:0] m_axi_model_wstrb,
    output logic                        m_axi_model_wlast,

    input  logic                  m_axi_model_bvalid,
    output logic                  m_axi_model_bready,
    input  logic [MODEL_ID_W-1:0] m_axi_model_bid,
    input  logic [           1:0] m_axi_model_bresp
);

  localparam int unsigned PTR_W = $clog2(BUF_WORDS);
  localparam int unsigned WRITES_W = $clog2(WRITES_MAX + 1);
  localparam int unsigned BQ_DEPTH = WRITES_MAX + 4;
  localparam int unsigned WOUT_DEPTH = 3;
  localparam int unsigned LEN_W = $clog2(BURST_MAX_BEATS);
  localparam int unsigned CREDIT_W = $clog2(WB_CREDITS + 1);
  localparam int unsigned HALF_BYTES = MODEL_BEAT_BYTES / 2;

  // Every credit reserves a buffer word and a burst queue entry from reset on, and the
  // buffer pointers wrap, so the depths are checked here rather than left to overflow.
  if ((WB_CREDITS == 0) || (WB_CREDITS > BUF_WORDS) || (WB_CREDITS > AWQ_DEPTH)) begin : g_credits_bad
    $error("WB_CREDITS must lie between 1 and both BUF_WORDS and AWQ_DEPTH");
  end
  if ((BUF_WORDS < 2) || (BUF_WORDS != 2 ** PTR_W)) begin : g_buffer_bad
    $error("BUF_WORDS must be a power of two of at least 2");
  end
  if (WRITES_MAX == 0) begin : g_writes_bad
    $error("WRITES_MAX must be at least 1");
  end

  // burst descriptor, a marker carries no beats and only closes its frame
  typedef struct packed {
    logic                    marker;
    logic [MODEL_ADDR_W-7:0] beat_addr;
    logic [LEN_W-1:0]        len;
    logic                    half;
    logic [COORD_W-1:0]      lines;
    logic                    tail;
    logic                    frame_end;
    logic                    tag;
    logic [FRAME_SEQ_W-1:0]  seq;
  } burst_desc_t;

  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic             half;
  } wdesc_t;

  typedef struct packed {
    logic                   marker;
    logic [COORD_W-1:0]     lines;
    logic                   tail;
    logic                   frame_end;
    logic                   tag;
    logic [FRAME_SEQ_W-1:0] seq;
  } bdesc_t;

  typedef struct packed {
    logic                    last;
    logic                    half;
    logic [MODEL_DATA_W-1:0] data;
  } wbeat_t;

  // intake
  logic                                   in_rec;
  logic                                   in_cut;
  logic                                   frame_open_q;
  logic                                   frame_tag_q;
  logic        [         FRAME_SEQ_W-1:0] frame_seq_q;
  logic        [        MODEL_ADDR_W-6:0] rec_slot_q;
  logic        [        MODEL_ADDR_W-6:0] rec_slot;
  logic                                   rec_odd;
  logic                                   cut_fresh;
  logic                                   half_valid_q;
  egb_record_t                            half_rec_q;
  logic        [             COORD_W-1:0] half_lines_q;
  logic                                   half_eol_q;
  logic        [             COORD_W-1:0] in_lines;

  // beat stage
  logic                                   beat_valid_q;
  logic                                   beat_end_only_q;
  logic        [        MODEL_DATA_W-1:0] beat_data_q;
  logic                                   beat_half_q;
  logic        [        MODEL_ADDR_W-7:0] beat_addr_q;
  logic        [             COORD_W-1:0] beat_lines_q;
  logic                                   beat_tail_q;
  logic                                   beat_end_q;
  logic                                   beat_tag_q;
  logic        [         FRAME_SEQ_W-1:0] beat_seq_q;

  // burst builder
  logic                                   build_open_q;
  logic        [        MODEL_ADDR_W-7:0] build_addr_q;
  logic        [               LEN_W-1:0] build_len_q;
  logic        [             COORD_W-1:0] build_lines_q;
  logic                                   build_tail_q;
  logic        [                 LEN_W:0] build_beats;
  logic                                   build_close;
  logic                                   awq_push;
  burst_desc_t                            awq_push_data;
  logic                                   awq_push_ready;
  logic                                   awq_valid;
  burst_desc_t                            awq_head;
  logic                                   awq_pop;
  logic        [ $clog2(AWQ_DEPTH+1)-1:0] awq_count;
  logic        [$clog2(WRITES_MAX+1)-1:0] wq_count;
  logic        [  $clog2(BQ_DEPTH+1)-1:0] bq_count;

  // address and data channels
  logic                                   aw_fire;
  logic                                   aw_tag;
  logic                                   marker_pass;
  logic        [            WRITES_W-1:0] writes_q;
  logic                                   wq_push_ready;
  logic                                   wq_valid;
  wdesc_t                                 wq_head;
  logic                                   wq_pop;
  logic                                   bq_push_ready;
  logic                                   bq_valid;
  bdesc_t                                 bq_head;
  logic                                   bq_pop;
  bdesc_t                                 bq_push_data;

  // buffer ram
  logic        [               PTR_W-1:0] wr_ptr_q;
  logic        [               PTR_W-1:0] rd_ptr_q;
  logic        [                 PTR_W:0] words_q;
  logic                                   ram_read;
  logic                                   ram_read_q;
  logic                                   ram_read_last_q;
  logic                                   ram_read_half_q;
  logic        [               LEN_W-1:0] read_beat_q;
  logic                                   read_last;
  logic                                   read_half;
  logic        [        MODEL_DATA_W-1:0] ram_rdata;
  logic        [$clog2(WOUT_DEPTH+1)-1:0] wout_count;
  logic                                   wout_push_ready;
  logic                                   wout_valid;
  wbeat_t                                 wout_head;
  wbeat_t                                 wout_push_data;
  logic                                   w_fire;

  // credits
  localparam int unsigned RESERVE_W = $clog2(BUF_WORDS + AWQ_DEPTH + 1);

  logic        [            CREDIT_W-1:0] credits_out_q;
  logic        [                 PTR_W:0] words_taken_q;
  logic        [           RESERVE_W-1:0] words_reserved;
  logic        [           RESERVE_W-1:0] entries_reserved;
  logic                                   beat_occupied;
  logic                                   credit_issue;

  // response side and fence
  logic                                   b_fire;
  logic                                   b_error;
  logic                                   resp_take;
  logic                                   resp_new_frame;
  logic        [             COORD_W-1:0] resp_target;
  logic                                   resp_pending_err;
  logic                                   fence_valid_q;
  logic                                   fence_tag_q;
  logic        [         FRAME_SEQ_W-1:0] fence_seq_q;
  logic                                   fence_closed_q;
  logic                                   fence_open_q;
  logic        [             COORD_W-1:0] reported_q;
  logic        [             COORD_W-1:0] target_q;
  logic                                   pending_err_q;
  logic                                   err_first_q;
  logic                                   err_rest_q;
  logic                                   first_line_q;
  logic                                   close_pending_q;
  logic                                   walker_idle;
  logic                                   walker_step;
  logic                                   resp_lines_more;
  logic                                   cut_report;
  logic                                   walker_close;

  // fixed attributes
  assign m_axi_model_awid = MODEL_AWID;
  assign m_axi_model_awsize = 3'd6;
  assign m_axi_model_awburst = 2'b01;
  assign m_axi_model_awlock = 1'b0;
  assign m_axi_model_awcache = 4'b0011;
  assign m_axi_model_awprot = 3'b000;
  assign m_axi_model_awqos = 4'd0;

  // intake, records pair into beats
  assign in_rec = eng_wb_valid && !eng_wb_rec.cut;
  assign in_cut = eng_wb_valid && eng_wb_rec.cut;
  assign rec_slot = eng_wb_rec.sof ?
      {eng_snap[eng_wb_rec.parity].cfg.model_base[MODEL_ADDR_W-1:6], 1'b0} : rec_slot_q;
  assign rec_odd = rec_slot[0];
  assign cut_fresh = in_cut && !frame_open_q;
  assign in_lines = eng_wb_rec.line + COORD_W'(eng_wb_rec.eol);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_tag_q  <= 1'b0;
      frame_seq_q  <= '0;
      half_valid_q <= 1'b0;
    end else begin
      if ((in_rec && eng_wb_rec.sof) || cut_fresh) begin
        frame_tag_q <= !frame_tag_q;
        frame_seq_q <= eng_snap[eng_wb_rec.parity].seq;
      end
      if (eng_wb_valid && (eng_wb_rec.cut || eng_wb_rec.sof || eng_wb_rec.eof)) begin
        frame_open_q <= in_rec && eng_wb_rec.sof && !eng_wb_rec.eof;
      end
      if (eng_wb_valid) begin
        half_valid_q <= in_rec && !rec_odd && !eng_wb_rec.eof;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_rec) begin
      rec_slot_q <= rec_slot + 1'b1;
    end
    if (in_rec && !rec_odd) begin
      half_rec_q   <= eng_wb_rec.rec;
      half_lines_q <= in_lines;
      half_eol_q   <= eng_wb_rec.eol;
    end
  end

  // beat stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q    <= 1'b0;
      beat_end_only_q <= 1'b0;
    end else begin
      beat_valid_q    <= (in_rec && (rec_odd || eng_wb_rec.eof)) || (in_cut && half_valid_q);
      beat_end_only_q <= in_cut && !half_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eng_wb_valid) begin
      beat_tag_q <= ((in_rec && eng_wb_rec.sof) || cut_fresh) ? !frame_tag_q : frame_tag_q;
      beat_seq_q <= ((in_rec && eng_wb_rec.sof) || cut_fresh) ?
          eng_snap[eng_wb_rec.parity].seq : frame_seq_q;
      beat_end_q <= in_cut || eng_wb_rec.eof;
      if (in_rec && rec_odd) begin
        beat_data_q  <= {eng_wb_rec.rec, half_rec_q};
        beat_half_q  <= 1'b0;
        beat_addr_q  <= rec_slot[MODEL_ADDR_W-6:1];
        beat_lines_q <= in_lines;
        beat_tail_q  <= !eng_wb_rec.eol;
      end else if (in_rec) begin
        beat_data_q  <= {REC_W'(0), eng_wb_rec.rec};
        beat_half_q  <= 1'b1;
        beat_addr_q  <= rec_slot[MODEL_ADDR_W-6:1];
        beat_lines_q <= in_lines;
        beat_tail_q  <= !eng_wb_rec.eol;
      end else begin
        beat_data_q  <= {REC_W'(0), half_rec_q};
        beat_half_q  <= 1'b1;
        beat_addr_q  <= rec_slot_q[MODEL_ADDR_W-6:1];
        beat_lines_q <= half_lines_q;
        beat_tail_q  <= !half_eol_q;
      end
    end
  end

  // burst builder
  assign build_beats = build_open_q ? (LEN_W + 1)'(build_len_q) + (LEN_W + 1)'(2) : (LEN_W + 1)'(1);
  assign build_close = beat_valid_q && (beat_end_q || (build_beats == (LEN_W + 1)'(BURST_MAX_BEATS)) ||
      (beat_addr_q[5:0] == 6'h3F));
  assign awq_push = build_close || beat_end_only_q;

  always_comb begin
    awq_push_data.marker    = beat_end_only_q && !build_open_q;
    awq_push_data.beat_addr = (build_open_q || beat_end_only_q) ? build_addr_q : beat_addr_q;
    awq_push_data.len       = beat_valid_q ? LEN_W'(build_beats - 1'b1) : build_len_q;
    awq_push_data.half      = beat_valid_q && beat_half_q;
    awq_push_data.lines     = beat_valid_q ? beat_lines_q : build_lines_q;
    awq_push_data.tail      = beat_valid_q ? beat_tail_q : build_tail_q;
    awq_push_data.frame_end = beat_end_q || beat_end_only_q;
    awq_push_data.tag       = beat_tag_q;
    awq_push_data.seq       = beat_seq_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_open_q <= 1'b0;
    end else if (awq_push) begin
      build_open_q <= 1'b0;
    end else if (beat_valid_q) begin
      build_open_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q && !build_close) begin
      if (!build_open_q) begin
        build_addr_q <= beat_addr_q;
      end
      build_len_q   <= LEN_W'(build_beats - 1'b1);
      build_lines_q <= beat_lines_q;
      build_tail_q  <= beat_tail_q;
    end
  end

  egb_fifo #(
      .WIDTH($bits(burst_desc_t)),
      .DEPTH(AWQ_DEPTH)
  ) u_aw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(awq_push),
      .push_ready(awq_push_ready),
      .push_data (awq_push_data),
      .pop_valid (awq_valid),
      .pop_ready (awq_pop),
      .pop_data  (awq_head),
      .count     (awq_count)
  );

  // address channel, markers go straight to the response queue
  assign m_axi_model_awvalid = awq_valid && !awq_head.marker && (writes_q < WRITES_W'(WRITES_MAX)) &&
      wq_push_ready && bq_push_ready;
  assign m_axi_model_awaddr = {awq_head.beat_addr, 6'd0};
  assign m_axi_model_awlen = 8'(awq_head.len);
  assign aw_fire = m_axi_model_awvalid && m_axi_model_awready;
  assign aw_tag = awq_head.tag;
  assign marker_pass = awq_valid && awq_head.marker && bq_push_ready;
  assign awq_pop = aw_fire || marker_pass;

  always_comb begin
    bq_push_data.marker    = awq_head.marker;
    bq_push_data.lines     = awq_head.lines;
    bq_push_data.tail      = awq_head.tail;
    bq_push_data.frame_end = awq_head.frame_end;
    bq_push_data.tag       = awq_head.tag;
    bq_push_data.seq       = awq_head.seq;
  end

  egb_fifo #(
      .WIDTH($bits(wdesc_t)),
      .DEPTH(WRITES_MAX)
  ) u_w_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(wq_push_ready),
      .push_data ({awq_head.len, awq_head.half}),
      .pop_valid (wq_valid),
      .pop_ready (wq_pop),
      .pop_data  (wq_head),
      .count     (wq_count)
  );

  egb_fifo #(
      .WIDTH($bits(bdesc_t)),
      .DEPTH(BQ_DEPTH)
  ) u_b_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(awq_pop),
      .push_ready(bq_push_ready),
      .push_data (bq_push_data),
      .pop_valid (bq_valid),
      .pop_ready (bq_pop),
      .pop_data  (bq_head),
      .count     (bq_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (aw_fire != b_fire) begin
      writes_q <= aw_fire ? writes_q + 1'b1 : writes_q - 1'b1;
    end
  end

  // buffer ram, beat writes take the port first
  assign read_last = (read_beat_q == wq_head.len);
  assign read_half = read_last && wq_head.half;
  assign ram_read = !beat_valid_q && wq_valid && ((wout_count + $clog2(
      WOUT_DEPTH + 1
  )'(ram_read_q)) < $clog2(
      WOUT_DEPTH + 1
  )'(WOUT_DEPTH));
  assign wq_pop = ram_read && read_last;

  egb_ram_1p #(
      .WIDTH(MODEL_DATA_W),
      .DEPTH(BUF_WORDS)
  ) u_buffer (
      .clk  (clk),
      .req  (beat_valid_q || ram_read),
      .write(beat_valid_q),
      .addr (beat_valid_q ? wr_ptr_q : rd_ptr_q),
      .wdata(beat_data_q),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      words_q         <= '0;
      read_beat_q     <= '0;
      ram_read_q      <= 1'b0;
      ram_read_last_q <= 1'b0;
      ram_read_half_q <= 1'b0;
    end else begin
      if (beat_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q    <= rd_ptr_q + 1'b1;
        read_beat_q <= read_last ? '0 : read_beat_q + 1'b1;
      end
      if (beat_valid_q != ram_read) begin
        words_q <= beat_valid_q ? words_q + 1'b1 : words_q - 1'b1;
      end
      ram_read_q      <= ram_read;
      ram_read_last_q <= read_last;
      ram_read_half_q <= read_half;
    end
  end

  assign wout_push_data.last = ram_read_last_q;
  assign wout_push_data.half = ram_read_half_q;
  assign wout_push_data.data = ram_rdata;

  egb_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WOUT_DEPTH)
  ) u_w_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ram_read_q),
      .push_ready(wout_push_ready),
      .push_data (wout_push_data),
      .pop_valid (wout_valid),
      .pop_ready (m_axi_model_wready),
      .pop_data  (wout_head),
      .count     (wout_count)
  );

  assign m_axi_model_wvalid = wout_valid;
  assign m_axi_model_wdata = wout_head.data;
  assign m_axi_model_wlast = wout_head.last;
  assign m_axi_model_wstrb = wout_head.half ? {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}} : '1;
  assign w_fire = m_axi_model_wvalid && m_axi_model_wready;

  // credits
  // Every credit held by the engine reserves a whole buffer word and a burst
  // queue entry, because a record can end a frame on a half beat and every
  // record or cut marker can push one burst. Neither can then overflow,
  // however many frames the buffer holds.
  assign beat_occupied = beat_valid_q || beat_end_only_q;
  assign words_reserved = RESERVE_W'(words_taken_q) + RESERVE_W'(credits_out_q);
  assign entries_reserved = RESERVE_W'(awq_count) + RESERVE_W'(beat_occupied) +
      RESERVE_W'(credits_out_q);
  assign credit_issue = (credits_out_q != CREDIT_W'(WB_CREDITS)) &&
      (words_reserved < RESERVE_W'(BUF_WORDS)) && (entries_reserved < RESERVE_W'(AWQ_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_out_q <= CREDIT_W'(WB_CREDITS);
      words_taken_q <= '0;
      wb_eng_credit <= 1'b0;
    end else begin
      if (credit_issue != eng_wb_valid) begin
        credits_out_q <= credit_issue ? credits_out_q + 1'b1 : credits_out_q - 1'b1;
      end
      if ((in_rec && !rec_odd) != ram_read) begin
        words_taken_q <= ram_read ? words_taken_q - 1'b1 : words_taken_q + 1'b1;
      end
      wb_eng_credit <= credit_issue;
    end
  end

  // responses in issue order
  assign walker_idle = (reported_q == target_q) && !close_pending_q;
  assign m_axi_model_bready = bq_valid && !bq_head.marker && walker_idle;
  assign b_fire = m_axi_model_bvalid && m_axi_model_bready;
  assign b_error = b_fire && m_axi_model_bresp[1];
  assign resp_take = b_fire || (bq_valid && bq_head.marker && walker_idle);
  assign bq_pop = resp_take;
  assign resp_new_frame = !fence_valid_q || (bq_head.tag != fence_tag_q);
  assign resp_target = resp_new_frame ? '0 : target_q;
  assign resp_pending_err = !resp_new_frame && pending_err_q;
  assign resp_lines_more = !bq_head.marker && (bq_head.lines > resp_target);
  assign walker_step = (reported_q != target_q);
  // The walker reports the cut line with error in one more step before it closes, because a
  // failed write of that line is still held in pending_err_q and no later burst completes the line.
  assign cut_report = close_pending_q && !walker_step && pending_err_q;
  assign walker_close = close_pending_q && !walker_step && !pending_err_q && !resp_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q   <= 1'b0;
      fence_tag_q     <= 1'b0;
      fence_seq_q     <= '0;
      fence_closed_q  <= 1'b1;
      fence_open_q    <= 1'b0;
      reported_q      <= '0;
      target_q        <= '0;
      pending_err_q   <= 1'b0;
      err_first_q     <= 1'b0;
      err_rest_q      <= 1'b0;
      first_line_q    <= 1'b0;
      close_pending_q <= 1'b0;
    end else begin
      if (resp_take) begin
        if (resp_new_frame) begin
          fence_valid_q <= 1'b1;
          fence_tag_q   <= bq_head.tag;
          fence_seq_q   <= bq_head.seq;
          target_q      <= '0;
        end
        if (resp_lines_more) begin
          target_q      <= bq_head.lines;
          err_first_q   <= resp_pending_err || b_error;
          err_rest_q    <= b_error;
          pending_err_q <= bq_head.tail && b_error;
        end else if (!bq_head.marker) begin
          pending_err_q <= resp_pending_err || b_error;
        end else if (resp_new_frame) begin
          pending_err_q <= 1'b0;
        end
      end

      if (cut_report) begin
        target_q      <= target_q + 1'b1;
        err_first_q   <= 1'b1;
        err_rest_q    <= 1'b1;
        pending_err_q <= 1'b0;
      end

      // a response is taken only while the walker is idle
      if ((resp_take && bq_head.frame_end) || walker_close) begin
        close_pending_q <= resp_take;
      end
      if ((resp_take && resp_new_frame) || walker_close) begin
        fence_closed_q <= !resp_take;
        fence_open_q   <= resp_take;
      end
      if ((resp_take && resp_new_frame) || walker_step) begin
        reported_q <= resp_take ? '0 : reported_q + 1'b1;
      end
      if ((resp_take && resp_lines_more) || walker_step) begin
        first_line_q <= resp_take;
      end
    end
  end

  assign wb_fc_line_valid          = walker_step && !resp_take;
  assign wb_fc_line.seq            = fence_seq_q;
  assign wb_fc_line.line           = reported_q;
  assign wb_fc_line.error          = first_line_q ? err_first_q : err_rest_q;
  assign wb_fc_closed              = walker_close;

  assign wb_fetch_fence.seq        = fence_seq_q;
  assign wb_fetch_fence.open       = fence_open_q;
  assign wb_fetch_fence.lines_done = reported_q;
  assign wb_fetch_fence.closed     = fence_closed_q;

  // The error pulse leaves a flop, a clock after its response, so that no path
  // runs from the B channel into the register file.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_regs_write_error <= 1'b0;
    end else if (b_fire || wb_regs_write_error) begin
      wb_regs_write_error <= b_error;
    end
  end

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_model_bid, m_axi_model_bresp[0], awq_push_ready,
                           wout_push_ready, w_fire, words_q, eng_snap,
                           awq_count, wq_count, bq_count, aw_tag};

endmodule

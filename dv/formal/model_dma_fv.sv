module model_dma_fv
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 2,
    parameter int unsigned FETCH_BURST_BEATS = BURST_MAX_BEATS,
    parameter int unsigned MAX_WIDTH = 66,
    parameter int unsigned FRAME_MIN_WIDTH = MIN_WIDTH,
    parameter int unsigned FRAME_MAX_WIDTH = MAX_WIDTH,
    parameter int unsigned MAX_LINES = 2,
    parameter int unsigned BASE_W = 13,
    parameter int unsigned WB_CREDITS = 64,
    parameter int unsigned WB_BUF_WORDS = 64,
    parameter int unsigned WB_WRITES_MAX = 16,
    parameter int unsigned WB_AWQ_DEPTH = 64
) (
    input logic                    clk,
    input logic                    reset,
    input logic [MODEL_ADDR_W-1:0] watch_choice,
    input logic                    start,
    input logic                    start_bypass,
    input logic [ FRAME_SEQ_W-1:0] run_length,
    input logic [MODEL_ADDR_W-1:0] start_base,
    input logic [     COORD_W-1:0] start_width,
    input logic [     COORD_W-1:0] start_height,
    input logic                    cut,
    input logic [             7:0] cut_recs,
    input logic                    cut_half,
    input logic                    eng_take,
    input logic                    eng_cut,
    input logic                    eng_send,
    input logic                    arready,
    input logic                    rvalid,
    input logic [             1:0] rresp,
    input logic                    awready,
    input logic                    wready,
    input logic                    bvalid,
    input logic [             1:0] bresp
);

  localparam int unsigned CNT_W = 8;
  localparam int unsigned ID_W = 3;
  localparam int unsigned RING = 4;
  localparam int unsigned FRAMES = 4;
  localparam int unsigned WOUT_W = 5;
  localparam int unsigned BEAT_ADDR_W = MODEL_ADDR_W - 6;

  // reset at any clock, the memory side with it
  logic powered_q = 1'b0;
  logic rst_n;
  logic [BEAT_ADDR_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    powered_q <= 1'b1;
    if (!powered_q) begin
      watch_q <= watch_choice[MODEL_ADDR_W-1:6];
    end
  end

  assign rst_n = powered_q && !reset;

  always_comb begin
    if (powered_q) begin
      assume (watch_q[BEAT_ADDR_W-1:BASE_W-5] == '0);
    end
  end

  // the two units

  egb_snap_t fetch_snap;
  logic fetch_start;
  logic fetch_prev_cut;
  logic fetch_cut;
  logic fetch_valid;
  logic fetch_ready;
  egb_fetch_rec_t fetch_rec;
  egb_fence_t fence;
  logic fetch_idle;
  logic arvalid;
  logic [MODEL_ID_W-1:0] arid;
  logic [MODEL_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic [3:0] arqos;
  logic rready;
  logic rlast;
  logic wb_valid;
  egb_wb_rec_t wb_rec;
  logic wb_credit;
  egb_snap_t [1:0] wb_snap;
  logic line_valid;
  egb_line_done_t line_done;
  logic closed_pulse;
  logic write_error;
  logic awvalid;
  logic [MODEL_ID_W-1:0] awid;
  logic [MODEL_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic [3:0] awqos;
  logic wvalid;
  logic [MODEL_DATA_W-1:0] wdata;
  logic [MODEL_BEAT_BYTES-1:0] wstrb;
  logic wlast;
  logic bready;

  egb_fetch #(
      .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
      .MAX_WIDTH        (MAX_WIDTH),
      .BURST_BEATS      (FETCH_BURST_BEATS)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .fc_fetch_start     (fetch_start),
      .fc_fetch_snap      (fetch_snap),
      .fc_fetch_prev_cut  (fetch_prev_cut),
      .eng_fetch_cut      (fetch_cut),
      .fetch_eng_valid    (fetch_valid),
      .fetch_eng_ready    (fetch_ready),
      .fetch_eng_rec      (fetch_rec),
      .wb_fetch_fence     (fence),
      .fetch_fc_idle      (fetch_idle),
      .m_axi_model_arvalid(arvalid),
      .m_axi_model_arready(arready),
      .m_axi_model_arid   (arid),
      .m_axi_model_araddr (araddr),
      .m_axi_model_arlen  (arlen),
      .m_axi_model_arsize (arsize),
      .m_axi_model_arburst(arburst),
      .m_axi_model_arlock (arlock),
      .m_axi_model_arcache(arcache),
      .m_axi_model_arprot (arprot),
      .m_axi_model_arqos  (arqos),
      .m_axi_model_rvalid (rvalid),
      .m_axi_model_rready (rready),
      .m_axi_model_rid    ('0),
      .m_axi_model_rdata  ('0),
      .m_axi_model_rresp  (rresp),
      .m_axi_model_rlast  (rlast)
  );

  egb_writeback #(
      .WB_CREDITS(WB_CREDITS),
      .BUF_WORDS (WB_BUF_WORDS),
      .WRITES_MAX(WB_WRITES_MAX),
      .AWQ_DEPTH (WB_AWQ_DEPTH)
  ) u_writeback (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_wb_valid       (wb_valid),
      .eng_wb_rec         (wb_rec),
      .wb_eng_credit      (wb_credit),
      .eng_snap           (wb_snap),
      .wb_fetch_fence     (fence),
      .wb_fc_line_valid   (line_valid),
      .wb_fc_line         (line_done),
      .wb_fc_closed       (closed_pulse),
      .wb_regs_write_error(write_error),
      .m_axi_model_awvalid(awvalid),
      .m_axi_model_awready(awready),
      .m_axi_model_awid   (awid),
      .m_axi_model_awaddr (awaddr),
      .m_axi_model_awlen  (awlen),
      .m_axi_model_awsize (awsize),
      .m_axi_model_awburst(awburst),
      .m_axi_model_awlock (awlock),
      .m_axi_model_awcache(awcache),
      .m_axi_model_awprot (awprot),
      .m_axi_model_awqos  (awqos),
      .m_axi_model_wvalid (wvalid),
      .m_axi_model_wready (wready),
      .m_axi_model_wdata  (wdata),
      .m_axi_model_wstrb  (wstrb),
      .m_axi_model_wlast  (wlast),
      .m_axi_model_bvalid (bvalid),
      .m_axi_model_bready (bready),
      .m_axi_model_bid    ('0),
      .m_axi_model_bresp  (bresp)
  );

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;
  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;

  // memory: read bursts answered in order, a write answered after its last beat

  logic [3:0] mem_bursts_q;
  logic [7:0] mem_len_q[4];
  logic [1:0] mem_head_q;
  logic [1:0] mem_tail_q;
  logic [7:0] mem_beat_q;
  logic [WOUT_W-1:0] mem_b_owed_q;

  assign rlast = (mem_beat_q == mem_len_q[mem_head_q]);

  always_comb begin
    if (rvalid) begin
      assume (mem_bursts_q != '0);
    end
    if (bvalid) begin
      assume (mem_b_owed_q != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      mem_len_q[mem_tail_q] <= arlen;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_bursts_q <= '0;
      mem_head_q <= '0;
      mem_tail_q <= '0;
      mem_beat_q <= '0;
      mem_b_owed_q <= '0;
    end else begin
      mem_bursts_q <= mem_bursts_q + 4'(ar_fire) - 4'(r_fire && rlast);
      mem_tail_q <= mem_tail_q + 2'(ar_fire);
      if (r_fire) begin
        mem_head_q <= mem_head_q + 2'(rlast);
        mem_beat_q <= rlast ? '0 : mem_beat_q + 1'b1;
      end
      mem_b_owed_q <= mem_b_owed_q + WOUT_W'(w_fire && wlast) - WOUT_W'(b_fire);
    end
  end

  // frames started, by frame number modulo the ring

  logic [MODEL_ADDR_W-1:0] frame_base_q[RING];
  logic [PAIR_W-1:0] frame_pairs_q[RING];
  logic [CNT_W-1:0] frame_total_q[RING];
  logic [FRAME_SEQ_W-1:0] frame_seq_q[RING];
  logic [RING-1:0] frame_cut_q;
  logic [CNT_W-1:0] frame_final_q[RING];
  logic [RING-1:0] frame_half_q;

  logic [ID_W-1:0] start_id_q;
  logic [ID_W-1:0] take_id_q;
  logic [ID_W-1:0] send_id_q;
  logic [ID_W-1:0] close_id_q;
  logic [ID_W-1:0] last_id;
  logic [CNT_W-1:0] take_count_q;
  logic [CNT_W-1:0] send_count_q;

  assign last_id = start_id_q - 1'b1;

  function automatic logic [1:0] slot(logic [ID_W-1:0] id);
    return id[1:0];
  endfunction

  function automatic logic [CNT_W-1:0] beats_of(logic [CNT_W-1:0] recs, logic ended);
    return ended ? ((recs + 1'b1) >> 1) : (recs >> 1);
  endfunction

  // records a frame passes to the writeback, once its end is known
  function automatic logic [CNT_W-1:0] sent_total(logic [ID_W-1:0] id);
    return frame_cut_q[slot(id)] ? (frame_final_q[slot(id)] - CNT_W'(frame_half_q[slot(id)])) :
        frame_total_q[slot(id)];
  endfunction

  // frame controller: starts, cuts, bypass runs and the snapshot rules

  logic [FRAME_SEQ_W-1:0] fc_seq_q;
  logic fc_model_seen_q;
  logic fc_after_bypass_q;
  logic fc_open_q;
  logic fc_prev_cut_q;
  logic [MODEL_ADDR_W-1:0] fc_base_q;
  logic [COORD_W-1:0] fc_width_q;
  logic [COORD_W-1:0] fc_height_q;
  logic [CNT_W-1:0] start_total;
  logic start_model;
  logic start_geom;
  logic drained;
  logic last_taken_one;
  logic cut_take;

  always_comb begin
    start_total = '0;
    for (int line = 0; line < MAX_LINES; line++) begin
      if (COORD_W'(line) < start_height) begin
        start_total = start_total + CNT_W'(start_width[COORD_W-1:1]);
      end
    end
  end

  assign start_model = start && !start_bypass;
  assign start_geom = !fc_model_seen_q || fc_after_bypass_q || (start_base != fc_base_q) ||
      (start_width != fc_width_q) || (start_height != fc_height_q);
  assign drained = fetch_idle && (take_id_q == start_id_q) && (send_id_q == start_id_q) &&
      (close_id_q == start_id_q);
  // the open frame's first pixel has reached the engine
  assign last_taken_one = (take_id_q == start_id_q) || ((take_id_q == last_id) && (take_count_q != '0));
  assign cut_take = cut && fc_open_q;

  always_comb begin
    if (start) begin
      assume (start_base[MODEL_ADDR_W-1:BASE_W] == '0);
      assume (!start_width[0] && (start_width >= COORD_W'(FRAME_MIN_WIDTH)) &&
              (start_width <= COORD_W'(FRAME_MAX_WIDTH)));
      assume ((start_height >= 1) && (start_height <= COORD_W'(MAX_LINES)));
      assume (ID_W'(start_id_q - close_id_q) < ID_W'(FRAMES));
      assume (!fc_open_q || last_taken_one);
      if (start_bypass || fc_after_bypass_q) begin
        assume (drained && !cut);
      end
    end
    if (cut) begin
      assume (fc_open_q && last_taken_one);
      if ((take_id_q == last_id)) begin
        assume (cut_recs >= take_count_q);
      end
      assume ((cut_recs != '0) && (cut_recs <= frame_total_q[slot(last_id)]));
      assume ((cut_recs != frame_total_q[slot(last_id)]) || cut_half);
      assume (take_id_q != start_id_q);
      assume (!cut_half || (send_id_q != last_id) || (send_count_q != cut_recs));
    end
  end

  always_comb begin
    fetch_snap = '0;
    fetch_snap.cfg.model_base = start_base;
    fetch_snap.cfg.width = start_width;
    fetch_snap.cfg.height = start_height;
    fetch_snap.seq = fc_seq_q;
    fetch_snap.geom_change = start_geom;
  end

  assign fetch_start = start_model;
  assign fetch_prev_cut = fc_prev_cut_q || cut_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_seq_q <= '0;
      fc_model_seen_q <= 1'b0;
      fc_after_bypass_q <= 1'b0;
      fc_open_q <= 1'b0;
      fc_prev_cut_q <= 1'b0;
      start_id_q <= '0;
    end else begin
      if (cut_take) begin
        fc_open_q <= 1'b0;
        fc_prev_cut_q <= 1'b1;
      end
      if (start_model) begin
        fc_seq_q <= fc_seq_q + 1'b1;
        fc_model_seen_q <= 1'b1;
        fc_after_bypass_q <= 1'b0;
        fc_open_q <= 1'b1;
        fc_prev_cut_q <= 1'b0;
        start_id_q <= start_id_q + 1'b1;
      end else if (start) begin
        // a run of bypass frames, 256 for a length of zero
        fc_seq_q <= fc_seq_q + run_length;
        fc_after_bypass_q <= 1'b1;
        fc_open_q <= 1'b0;
        fc_prev_cut_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_model) begin
      fc_base_q <= start_base;
      fc_width_q <= start_width;
      fc_height_q <= start_height;
      frame_base_q[slot(start_id_q)] <= {start_base[MODEL_ADDR_W-1:6], 6'd0};
      frame_pairs_q[slot(start_id_q)] <= start_width[COORD_W-1:1];
      frame_total_q[slot(start_id_q)] <= start_total;
      frame_seq_q[slot(start_id_q)] <= fc_seq_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cut_q <= '0;
    end else begin
      if (cut_take) begin
        frame_cut_q[slot(last_id)] <= 1'b1;
      end
      if (start_model) begin
        frame_cut_q[slot(start_id_q)] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cut_take) begin
      frame_final_q[slot(last_id)] <= cut_recs;
      frame_half_q[slot(last_id)] <= cut_half;
    end
  end

  // engine: takes the records of its frame in order and hands them on

  logic take_live;
  logic [CNT_W-1:0] take_limit;
  logic take_fire;
  logic take_last;
  logic cut_issue;
  logic take_cut_done_q;
  logic send_live;
  logic [CNT_W-1:0] send_limit;
  logic [CNT_W-1:0] send_taken;
  logic send_rec;
  logic send_marker;
  logic send_last;
  logic [7:0] credits_q;
  logic [COORD_W-1:0] send_x_q;
  logic [COORD_W-1:0] send_y_q;
  logic send_eol;

  assign take_live = (take_id_q != start_id_q);
  assign take_limit = frame_cut_q[slot(take_id_q)] ? frame_final_q[slot(take_id_q)] :
      frame_total_q[slot(take_id_q)];
  assign fetch_ready = eng_take && take_live && (take_count_q < take_limit);
  assign take_fire = fetch_valid && fetch_ready;
  assign take_last = take_fire && !frame_cut_q[slot(take_id_q)] &&
      (take_count_q + 1'b1 == frame_total_q[slot(take_id_q)]);
  assign cut_issue = eng_cut && take_live && frame_cut_q[slot(take_id_q)] &&
      (take_count_q == frame_final_q[slot(take_id_q)]);
  assign fetch_cut = cut_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_id_q <= '0;
      take_count_q <= '0;
    end else if (take_last || cut_issue) begin
      take_id_q <= take_id_q + 1'b1;
      take_count_q <= '0;
    end else if (take_fire) begin
      take_count_q <= take_count_q + 1'b1;
    end
  end

  assign send_live = (send_id_q != start_id_q);
  assign send_limit = frame_cut_q[slot(send_id_q)] ? sent_total(send_id_q) :
      frame_total_q[slot(send_id_q)];
  assign send_taken = (send_id_q == take_id_q) ? take_count_q : send_limit;
  assign send_rec = eng_send && (credits_q != '0) && send_live && (send_count_q < send_limit) &&
      (send_count_q < send_taken);
  // a cut marker follows the fetch cut and the frame's last record
  assign send_marker = eng_send && (credits_q != '0) && send_live && (send_id_q != take_id_q) &&
      frame_cut_q[slot(send_id_q)] && (send_count_q == send_limit);
  assign send_last = send_rec && !frame_cut_q[slot(send_id_q)] &&
      (send_count_q + 1'b1 == frame_total_q[slot(send_id_q)]);
  assign send_eol = (send_x_q == COORD_W'(frame_pairs_q[slot(send_id_q)]) - 1'b1);

  always_comb begin
    wb_rec = '0;
    wb_rec.cut = send_marker;
    wb_rec.sof = send_rec && (send_count_q == '0);
    wb_rec.eol = send_rec && send_eol;
    wb_rec.eof = send_last;
    wb_rec.parity = frame_seq_q[slot(send_id_q)][0];
    wb_rec.line = send_y_q;
    wb_snap = '0;
    wb_snap[0].cfg.model_base = frame_base_q[slot(send_id_q)];
    wb_snap[0].seq = frame_seq_q[slot(send_id_q)];
    wb_snap[1] = wb_snap[0];
  end

  assign wb_valid = send_rec || send_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_id_q <= '0;
      send_count_q <= '0;
      send_x_q <= '0;
      send_y_q <= '0;
      credits_q <= 8'(WB_CREDITS);
    end else begin
      credits_q <= credits_q - 8'(wb_valid) + 8'(wb_credit);
      if (send_last || send_marker) begin
        send_id_q <= send_id_q + 1'b1;
        send_count_q <= '0;
        send_x_q <= '0;
        send_y_q <= '0;
      end else if (send_rec) begin
        send_count_q <= send_count_q + 1'b1;
        send_x_q <= send_eol ? '0 : send_x_q + 1'b1;
        send_y_q <= send_eol ? send_y_q + 1'b1 : send_y_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_id_q <= '0;
    end else if (closed_pulse) begin
      close_id_q <= close_id_q + 1'b1;
    end
  end

  // reads of the frame being read, and the burst left to issue after its cut

  logic [ID_W-1:0] read_id_q;
  logic [CNT_W-1:0] read_next_q;
  logic [CNT_W-1:0] read_beats_q;
  logic [MODEL_ADDR_W-1:0] read_base_q;
  logic read_cut_q;
  logic read_extra_q;
  logic [1:0] read_watch_q;
  logic read_done;
  logic [ID_W-1:0] ar_id;
  logic [CNT_W-1:0] ar_next;
  logic [CNT_W-1:0] ar_beats;
  logic [MODEL_ADDR_W-1:0] ar_base;
  logic ar_new;
  logic [BEAT_ADDR_W-1:0] ar_beat;
  logic ar_watch;
  logic read_watch_below;

  assign read_done = (read_next_q == read_beats_q) || (read_cut_q && !read_extra_q);
  assign ar_new = read_done;
  assign ar_id = ar_new ? read_id_q + 1'b1 : read_id_q;
  assign ar_next = ar_new ? '0 : read_next_q;
  assign ar_beats = ar_new ? ((frame_total_q[slot(ar_id)] + 1'b1) >> 1) : read_beats_q;
  assign ar_base = ar_new ? frame_base_q[slot(ar_id)] : read_base_q;
  assign ar_beat = araddr[MODEL_ADDR_W-1:6];
  assign ar_watch = ar_fire && (watch_q >= ar_beat) &&
      ({1'b0, watch_q} <= {1'b0, ar_beat} + (BEAT_ADDR_W + 1)'(arlen));
  assign read_watch_below = (watch_q >= read_base_q[MODEL_ADDR_W-1:6]) &&
      ({1'b0, watch_q} < {1'b0, read_base_q[MODEL_ADDR_W-1:6]} + (BEAT_ADDR_W + 1)'(read_next_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_id_q <= '1;
      read_next_q <= '0;
      read_beats_q <= '0;
      read_cut_q <= 1'b0;
      read_extra_q <= 1'b0;
      read_watch_q <= '0;
    end else begin
      if (ar_fire) begin
        read_id_q <= ar_id;
        read_next_q <= ar_next + CNT_W'(arlen) + 1'b1;
        read_beats_q <= ar_beats;
        read_base_q <= ar_base;
        read_watch_q <= (ar_new ? 2'd0 : read_watch_q) + 2'(ar_watch);
        read_extra_q <= 1'b0;
        if (ar_new) begin
          read_cut_q <= 1'b0;
        end
      end
      if (cut_issue && (read_id_q == take_id_q) && !read_done) begin
        read_cut_q <= 1'b1;
        read_extra_q <= arvalid && !arready;
      end
    end
  end

  // writes of the frame being written, and of the next once it is complete

  logic [ID_W-1:0] write_id_q;
  logic [CNT_W-1:0] write_next_q;
  logic [1:0] write_watch_q;
  logic write_done;
  logic [ID_W-1:0] aw_id;
  logic [CNT_W-1:0] aw_next;
  logic aw_ended;
  logic [CNT_W-1:0] aw_recs;
  logic [CNT_W-1:0] aw_avail;
  logic [BEAT_ADDR_W-1:0] aw_beat;
  logic aw_watch;
  logic write_watch_below;
  logic [MODEL_ADDR_W-1:0] write_base;

  assign write_done = (write_id_q != send_id_q) &&
      (write_next_q == ((sent_total(write_id_q) + 1'b1) >> 1));
  assign aw_id = write_done ? write_id_q + 1'b1 : write_id_q;
  assign aw_next = write_done ? '0 : write_next_q;
  assign aw_ended = (aw_id != send_id_q);
  assign aw_recs = aw_ended ? sent_total(aw_id) : send_count_q;
  assign aw_avail = beats_of(aw_recs, aw_ended);
  assign write_base = frame_base_q[slot(write_id_q)];
  assign aw_beat = awaddr[MODEL_ADDR_W-1:6];
  assign aw_watch = aw_fire && (watch_q >= aw_beat) &&
      ({1'b0, watch_q} <= {1'b0, aw_beat} + (BEAT_ADDR_W + 1)'(awlen));
  assign write_watch_below = (watch_q >= write_base[MODEL_ADDR_W-1:6]) &&
      ({1'b0, watch_q} < {1'b0, write_base[MODEL_ADDR_W-1:6]} + (BEAT_ADDR_W + 1)'(write_next_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_id_q <= '0;
      write_next_q <= '0;
      write_watch_q <= '0;
    end else if (aw_fire) begin
      write_id_q <= aw_id;
      write_next_q <= aw_next + CNT_W'(awlen) + 1'b1;
      write_watch_q <= (write_done ? 2'd0 : write_watch_q) + 2'(aw_watch);
    end else if (write_done) begin
      write_id_q <= write_id_q + 1'b1;
      write_next_q <= '0;
      write_watch_q <= '0;
    end
  end

  // W beats of the frame whose beats leave the writeback

  logic [ID_W-1:0] wout_id_q;
  logic [CNT_W-1:0] wout_next_q;
  logic wout_done;
  logic [ID_W:0] buffer_frames;

  assign wout_done = (wout_id_q != send_id_q) &&
      (wout_next_q == ((sent_total(wout_id_q) + 1'b1) >> 1));
  assign buffer_frames = (ID_W + 1)'(ID_W'(send_id_q - wout_id_q)) +
      (ID_W + 1)'(send_count_q != '0) - (ID_W + 1)'(wout_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wout_id_q <= '0;
      wout_next_q <= '0;
    end else if (wout_done) begin
      wout_id_q <= wout_id_q + 1'b1;
      wout_next_q <= CNT_W'(w_fire);
    end else if (w_fire) begin
      wout_next_q <= wout_next_q + 1'b1;
    end
  end

  // the watched beat: a read opens a debt that its frame's B response, or a
  // cut before the beat, settles

  logic owed_q;
  logic [ID_W-1:0] owed_id_q;
  logic owed_aw_q;
  logic [WOUT_W-1:0] owed_ahead_q;
  logic [WOUT_W-1:0] writes_q;
  logic owed_b;
  logic owed_dropped;
  logic ar_after_marker;

  assign owed_b = owed_q && owed_aw_q && b_fire && (owed_ahead_q == '0);
  // a burst left over after a cut can read the beat once its frame's marker has gone, and then
  // nothing is owed
  assign ar_after_marker = ((ID_W'(start_id_q - ar_id) > ID_W'(start_id_q - send_id_q)) ||
      (send_marker && (send_id_q == ar_id))) &&
      ({1'b0, watch_q} >= {1'b0, frame_base_q[slot(ar_id)][MODEL_ADDR_W-1:6]} +
      (BEAT_ADDR_W + 1)'((sent_total(ar_id) + 1'b1) >> 1));
  // the frame passed its last record on without the watched beat
  assign owed_dropped = owed_q && !owed_aw_q && send_marker && (send_id_q == owed_id_q) &&
      ({1'b0, watch_q} >= {1'b0, frame_base_q[slot(owed_id_q)][MODEL_ADDR_W-1:6]} +
      (BEAT_ADDR_W + 1)'((sent_total(owed_id_q) + 1'b1) >> 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      owed_aw_q <= 1'b0;
      owed_ahead_q <= '0;
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + WOUT_W'(aw_fire) - WOUT_W'(b_fire);
      if (ar_watch && !ar_after_marker) begin
        owed_q <= 1'b1;
        owed_id_q <= ar_id;
        owed_aw_q <= 1'b0;
      end else if (aw_watch) begin
        owed_aw_q <= 1'b1;
        owed_ahead_q <= writes_q - WOUT_W'(b_fire);
      end else if (owed_b || owed_dropped) begin
        owed_q <= 1'b0;
        owed_aw_q <= 1'b0;
      end else if (owed_aw_q && b_fire) begin
        owed_ahead_q <= owed_ahead_q - 1'b1;
      end
    end
  end

  // properties

  logic [ID_W-1:0] ar_age;
  logic [ID_W-1:0] aw_age;

  assign ar_age = start_id_q - ar_id;
  assign aw_age = start_id_q - aw_id;

  // a fault task may keep only the cut rule or only the bounds, so that the fault shows there
  // rather than on the ordering it also breaks
`ifndef BOUNDS_ONLY
`ifndef WRITE_ONLY
  always_comb begin
    if (rst_n) begin
      // the frame after a cut reads only once the cut has reached the fetch
      read_after_cut : assert (!arvalid || !ar_new || (ar_age == ID_W'(FRAMES)) ||
          !frame_cut_q[slot(ar_id - 1'b1)] || (ID_W'(take_id_q - ar_id) < ID_W'(FRAMES)));
    end
  end
`endif
`endif

`ifndef BOUNDS_ONLY
`ifndef CUT_ONLY
  always_comb begin
    if (rst_n) begin
`ifndef WRITE_ONLY
      // every read lies at the next beat of a started frame, inside it
      read_in_order : assert (!arvalid || ((ar_age != '0) && (ar_age <= ID_W'(FRAMES)) &&
          (araddr == ar_base + MODEL_ADDR_W'({ar_next, 6'd0})) &&
          (ar_next + CNT_W'(arlen) + 1'b1 <= ar_beats)));
      read_once : assert (read_watch_q == 2'(read_watch_below));
      // the engine takes only records whose beat was requested
      read_before_take : assert (!take_fire || ((read_id_q != take_id_q) &&
          (ID_W'(read_id_q - take_id_q) < ID_W'(FRAMES))) ||
          ((read_id_q == take_id_q) && (CNT_W'(take_count_q >> 1) < read_next_q)));
`endif
      write_in_order : assert (!awvalid || ((aw_age != '0) && (aw_age <= ID_W'(FRAMES)) &&
          (awaddr == frame_base_q[slot(aw_id)] + MODEL_ADDR_W'({aw_next, 6'd0})) &&
          (aw_next + CNT_W'(awlen) + 1'b1 <= aw_avail)));
      write_once : assert (write_watch_q == 2'(write_watch_below));
`ifndef WRITE_ONLY
      read_after_write : assert (!ar_watch || !owed_q);
`endif
      write_after_read : assert (!aw_watch || (owed_q && !owed_aw_q && (owed_id_q == aw_id)));
      // frames_in_order follows from this one, so the order task leaves it out to show the
      // other failing on its own
`ifndef ORDER_ONLY
      closed_after_writes : assert (!closed_pulse || ((aw_id != close_id_q) &&
          (ID_W'(aw_id - close_id_q) <= ID_W'(FRAMES))));
`endif
      frames_in_order : assert ((ID_W'(start_id_q - close_id_q) <= ID_W'(FRAMES)) &&
          (ID_W'(start_id_q - take_id_q) <= ID_W'(start_id_q - close_id_q)) &&
          (ID_W'(start_id_q - send_id_q) <= ID_W'(start_id_q - close_id_q)));
    end
  end
`endif
`endif

  // buffer and queue bounds of the writeback
`ifndef CUT_ONLY
  always_comb begin
    if (rst_n) begin
      buffer_two_frames : assert (buffer_frames <= 2);
      burst_queue_room : assert (!u_writeback.u_aw_queue.push_valid ||
          u_writeback.u_aw_queue.push_ready);
    end
  end
`endif

  // helper invariants of the unbounded write-side proof
`ifdef WRITE_INV
`include "model_dma_write_inv.sv"
`endif
`ifdef BUFFER_INV
`include "model_dma_wbuf_inv.sv"
`endif

  logic unused;
  assign unused = ^{fetch_rec, line_valid, line_done, write_error, wdata, wstrb, arid, arsize,
                    arburst, arlock, arcache, arprot, arqos, awid, awsize, awburst, awlock,
                    awcache, awprot, awqos, fence, r_fire, rresp, bresp};

endmodule

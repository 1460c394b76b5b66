module fetch_fv
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 2,
    parameter int unsigned MAX_WIDTH = 128,
    parameter int unsigned MIN_LINES = 2,
    parameter int unsigned MAX_LINES = 3,
    parameter int unsigned BASE_W = 14,
    parameter int unsigned FRAME_MAX_WIDTH = MAX_WIDTH,
    parameter bit PROGRESS = 1'b0,
    parameter int unsigned PROGRESS_LIMIT = 60
) (
    input logic                   clk,
    input logic                   start,
    input logic [MODEL_ADDR_W-1:0] start_base,
    input logic [    COORD_W-1:0] start_width,
    input logic [    COORD_W-1:0] start_height,
    input logic [FRAME_SEQ_W-1:0] start_seq,
    input logic                   start_geom,
    input logic                   start_prev_cut,
    input logic                   cut,
    input logic                   eng_ready,
    input egb_fence_t             fence,
    input logic [            1:0] fence_pos,
    input logic                   arready,
    input logic                   rvalid,
    input logic [            1:0] rresp
);

  localparam int unsigned REC_CNT_W = 16;
  localparam int unsigned OUT_W = 4;

  logic rst_n = 1'b0;
  egb_snap_t snap;
  logic fetch_valid;
  egb_fetch_rec_t fetch_rec;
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
  logic ar_fire;
  logic r_fire;
  logic cur_fenced_q;
  logic cur_valid_q;
  logic [MODEL_ADDR_W-1:0] cur_base_q;
  logic [PAIR_W-1:0] cur_pairs_q;
  logic [REC_CNT_W-1:0] cur_total_q;
  logic [REC_CNT_W-1:0] cur_next_q;
  logic [FRAME_SEQ_W-1:0] cur_seq_q;
  logic cur_geom_q;
  logic cur_stopped_q;
  logic cur_one_more_q;
  logic prev_valid_q;
  logic [FRAME_SEQ_W-1:0] prev_seq_q;
  logic ar_new_frame;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  always_comb begin
    snap = '0;
    snap.cfg.model_base = start_base;
    snap.cfg.width = start_width;
    snap.cfg.height = start_height;
    snap.seq = start_seq;
    snap.geom_change = start_geom;
  end

  egb_fetch #(
      .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
      .MAX_WIDTH        (MAX_WIDTH)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fc_fetch_start     (start),
      .fc_fetch_snap      (snap),
      .fc_fetch_prev_cut  (start_prev_cut),
      .eng_fetch_cut      (cut),
      .fetch_eng_valid    (fetch_valid),
      .fetch_eng_ready    (eng_ready),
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

  assign ar_fire = arvalid && arready;
  assign r_fire = rvalid && rready;

  // memory: bursts answered in order, rlast on the last beat
  logic [OUT_W-1:0] mem_bursts_q;
  logic [7:0] mem_len_q[4];
  logic [1:0] mem_head_q;
  logic [1:0] mem_tail_q;
  logic [7:0] mem_beat_q;

  assign rlast = (mem_beat_q == mem_len_q[mem_head_q]);

  always_comb begin
    if (rvalid) begin
      assume (mem_bursts_q != '0);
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
    end else begin
      mem_bursts_q <= mem_bursts_q + OUT_W'(ar_fire) - OUT_W'(r_fire && rlast);
      mem_tail_q <= mem_tail_q + 2'(ar_fire);
      if (r_fire) begin
        mem_head_q <= mem_head_q + 2'(rlast);
        mem_beat_q <= rlast ? '0 : mem_beat_q + 1'b1;
      end
    end
  end

  // frame controller and engine
  logic held_valid_q;
  logic held_prev_cut_q;
  logic [MODEL_ADDR_W-1:0] held_base_q;
  logic [PAIR_W-1:0] held_pairs_q;
  logic [REC_CNT_W-1:0] held_total_q;
  logic [FRAME_SEQ_W-1:0] held_seq_q;
  logic held_geom_q;
  logic started_q;
  logic [FRAME_SEQ_W-1:0] last_seq_q;
  logic [FRAME_SEQ_W-1:0] seq_step;
  logic held_follows;
  logic [REC_CNT_W-1:0] start_total;
  logic cut_since_start_q;
  logic popped_since_cut_q;
  logic pop_fire;

  assign pop_fire = fetch_valid && eng_ready;
  assign seq_step = start_seq - last_seq_q;
  assign held_follows = (held_seq_q == cur_seq_q + 1'b1);

  always_comb begin
    start_total = '0;
    for (int line = 0; line < MAX_LINES; line++) begin
      if (COORD_W'(line) < start_height) begin
        start_total = start_total + REC_CNT_W'(start_width[COORD_W-1:1]);
      end
    end
  end

  always_comb begin
    if (start) begin
      assume (!held_valid_q && !u_dut.start_held_q);
      assume (start_base[MODEL_ADDR_W-1:BASE_W] == '0);
      assume (!start_width[0] && (start_width >= COORD_W'(MIN_WIDTH)) &&
              (start_width <= COORD_W'(FRAME_MAX_WIDTH)));
      assume ((start_height >= COORD_W'(MIN_LINES)) && (start_height <= COORD_W'(MAX_LINES)));
      assume (start_prev_cut || !cut_since_start_q);
      assume (started_q || !start_prev_cut);
    end
    if (cut) begin
      assume (popped_since_cut_q && !cut_since_start_q && !start);
      assume (!held_valid_q || held_prev_cut_q);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      last_seq_q <= start_seq;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      cut_since_start_q <= 1'b0;
      popped_since_cut_q <= 1'b0;
    end else begin
      started_q <= started_q || start;
      if (start) begin
        cut_since_start_q <= 1'b0;
      end else if (cut) begin
        cut_since_start_q <= 1'b1;
      end
      if (cut) begin
        popped_since_cut_q <= 1'b0;
      end else if (pop_fire) begin
        popped_since_cut_q <= 1'b1;
      end
    end
  end

  // The fence shows a frame that has begun reading, moves only to newer
  // frames, and within a frame only counts lines up and closes once.
  typedef enum logic [1:0] {
    FENCE_OLD,
    FENCE_PREV,
    FENCE_CUR
  } fence_pos_e;

  fence_pos_e fence_pos_q;
  fence_pos_e fence_pos_now;
  logic [FRAME_SEQ_W-1:0] fence_old_seq_q;
  egb_fence_t fence_q;
  logic fence_reset_q;

  assign fence_pos_now = fence_pos_e'(fence_pos);

  always_comb begin
    assume (fence_pos_now != fence_pos_e'(2'd3));
    // Model frames count up by one. Any other step ends a bypass run, which
    // starts only once the fetch is idle and every earlier frame has closed.
    if (start && started_q && (seq_step != FRAME_SEQ_W'(1))) begin
      assume (fetch_idle && (fence_pos_now == FENCE_CUR) && fence.closed);
    end
    assume (fence_pos_now >= fence_pos_q);
    if (fence_pos_now == FENCE_CUR) begin
      assume (cur_valid_q && (fence.seq == cur_seq_q));
    end
    if (fence_pos_now == FENCE_PREV) begin
      assume (prev_valid_q && (fence.seq == prev_seq_q));
    end
    if (fence_pos_now == FENCE_OLD) begin
      assume (fence.seq == fence_old_seq_q);
    end
    if (!rst_n || (fence_reset_q && (fence_pos_now == FENCE_OLD))) begin
      assume (fence.closed && (fence.lines_done == '0));
    end else if (fence_pos_now == fence_pos_q) begin
      assume (fence.lines_done >= fence_q.lines_done);
      assume (!fence_q.closed || fence.closed);
      assume (!fence_q.closed || (fence.lines_done == fence_q.lines_done));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_pos_q <= FENCE_OLD;
      fence_old_seq_q <= '0;
      fence_reset_q <= 1'b1;
    end else begin
      fence_pos_q <= fence_pos_now;
      if (fence_pos_now != FENCE_OLD) begin
        fence_reset_q <= 1'b0;
      end
      if (ar_fire && ar_new_frame) begin
        if (fence_pos_now == FENCE_CUR) begin
          fence_pos_q <= FENCE_PREV;
        end else if (fence_pos_now == FENCE_PREV) begin
          fence_pos_q <= FENCE_OLD;
          fence_old_seq_q <= prev_seq_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    fence_q <= fence;
  end

  // reference sequencer: the frame being read and the start held behind it

  logic cur_active;
  logic [MODEL_ADDR_W-1:0] want_base;
  logic [PAIR_W-1:0] want_pairs;
  logic [REC_CNT_W-1:0] want_total;
  logic [REC_CNT_W-1:0] want_first;
  logic want_prev_valid;
  logic want_geom;
  logic [MODEL_ADDR_W-1:0] want_addr;
  logic [REC_CNT_W-1:0] want_left;
  logic [REC_CNT_W-1:0] want_page_beats;
  logic [REC_CNT_W-1:0] want_beats;
  logic [REC_CNT_W-1:0] want_last_rec;
  logic [REC_CNT_W-1:0] want_last_line;
  logic want_fence_ok;

  assign cur_active = cur_valid_q && (cur_next_q < cur_total_q) &&
      (!cur_stopped_q || cur_one_more_q);
  assign ar_new_frame = !cur_active;

  always_comb begin
    if (ar_new_frame) begin
      want_base = held_base_q;
      want_pairs = held_pairs_q;
      want_total = held_total_q;
      want_first = '0;
      want_prev_valid = cur_valid_q && held_follows;
      want_geom = held_geom_q;
    end else begin
      want_base = cur_base_q;
      want_pairs = cur_pairs_q;
      want_total = cur_total_q;
      want_first = cur_next_q;
      want_prev_valid = prev_valid_q && cur_fenced_q;
      want_geom = cur_geom_q;
    end
    want_addr = want_base + MODEL_ADDR_W'({want_first, 5'd0});
    want_left = (want_total - want_first + 1'b1) >> 1;
    want_page_beats = REC_CNT_W'(7'd64 - {1'b0, want_addr[11:6]});
    want_beats = want_left;
    if (want_page_beats < want_beats) begin
      want_beats = want_page_beats;
    end
    if (REC_CNT_W'(BURST_MAX_BEATS) < want_beats) begin
      want_beats = REC_CNT_W'(BURST_MAX_BEATS);
    end
    want_last_rec = want_first + (want_beats << 1) - 1'b1;
    if (want_last_rec >= want_total) begin
      want_last_rec = want_total - 1'b1;
    end
    want_last_line = '0;
    for (int line = 1; line < MAX_LINES; line++) begin
      if (want_last_rec >= REC_CNT_W'(want_pairs) * REC_CNT_W'(line)) begin
        want_last_line = REC_CNT_W'(line);
      end
    end
    // by the fence's position, so that no sequence number can alias
    want_fence_ok = !want_prev_valid || (!ar_new_frame && (fence_pos_now == FENCE_CUR)) || (
        (fence_pos_now == (ar_new_frame ? FENCE_CUR : FENCE_PREV)) && (fence.closed || (!want_geom &&
         (REC_CNT_W'(fence.lines_done) > want_last_line))));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_prev_cut_q <= 1'b0;
      cur_valid_q <= 1'b0;
      cur_stopped_q <= 1'b0;
      cur_one_more_q <= 1'b0;
      prev_valid_q <= 1'b0;
      cur_fenced_q <= 1'b0;
    end else begin
      if (start) begin
        held_valid_q <= 1'b1;
        held_prev_cut_q <= start_prev_cut;
      end
      if (ar_fire && ar_new_frame) begin
        held_valid_q <= 1'b0;
        cur_valid_q <= 1'b1;
        prev_valid_q <= cur_valid_q;
        cur_fenced_q <= held_follows;
        cur_stopped_q <= 1'b0;
        cur_one_more_q <= 1'b0;
      end else if (cut) begin
        cur_stopped_q <= 1'b1;
        cur_one_more_q <= arvalid && !arready && !ar_new_frame;
      end else if (ar_fire) begin
        cur_one_more_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      held_base_q <= {start_base[MODEL_ADDR_W-1:6], 6'd0};
      held_pairs_q <= start_width[COORD_W-1:1];
      held_total_q <= start_total;
      held_seq_q <= start_seq;
      held_geom_q <= start_geom;
    end
    if (ar_fire) begin
      cur_next_q <= want_first + (want_beats << 1);
      if (ar_new_frame) begin
        cur_base_q <= held_base_q;
        cur_pairs_q <= held_pairs_q;
        cur_total_q <= held_total_q;
        cur_seq_q <= held_seq_q;
        cur_geom_q <= held_geom_q;
        prev_seq_q <= cur_seq_q;
      end
    end
  end

  // read bursts accepted and not yet finished on R
  logic [OUT_W-1:0] out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + OUT_W'(ar_fire) - OUT_W'(r_fire && rlast);
    end
  end

  always_comb begin
    if (rst_n) begin
      read_expected : assert (!arvalid || !ar_new_frame || held_valid_q);
      read_in_order : assert (!arvalid || (araddr == want_addr));
      read_length : assert (!arvalid || (9'(arlen) + 9'd1 == 9'(want_beats)));
      read_no_4k_cross : assert (!arvalid || ((arlen < 8'(BURST_MAX_BEATS)) &&
          ((13'(araddr[11:0]) + 13'({arlen, 6'd0}) + 13'd64) <= 13'(BOUNDARY_BYTES))));
      read_fence : assert (!arvalid || want_fence_ok);
      read_outstanding : assert (out_q <= OUT_W'(FETCH_OUTSTANDING));
      read_attributes : assert ((arid == MODEL_ARID) && (arsize == 3'd6) && (arburst == 2'b01) &&
          !arlock && (arcache == 4'b0011) && (arprot == 3'b000) && (arqos == 4'd0));
    end
  end

  // one frame after reset with a responsive memory and engine
  logic [7:0] since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= '0;
    end else if (start || (started_q && (since_start_q != '1))) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  always_comb begin
    if (PROGRESS) begin
      assume (arready && eng_ready && !cut);
      assume (rvalid == (mem_bursts_q != '0));
      assume (!start || !started_q);
      if (rst_n && started_q && (since_start_q >= 8'(PROGRESS_LIMIT))) begin
        frame_drained : assert (fetch_idle && cur_valid_q && (cur_next_q >= cur_total_q));
      end
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover_behind_open_fence : cover (ar_fire && want_prev_valid &&
          (fence_pos_now == (ar_new_frame ? FENCE_CUR : FENCE_PREV)) && !fence.closed);
      // the frame after a run whose sequence number equals the one before the run
      cover_after_alias : cover (ar_fire && ar_new_frame && cur_valid_q && !cur_fenced_q &&
          held_follows && prev_valid_q && (cur_seq_q == prev_seq_q));
      cover_page_split : cover (ar_fire && (want_page_beats < want_left) &&
          (want_page_beats < REC_CNT_W'(BURST_MAX_BEATS)));
      cover_after_cut : cover (ar_fire && ar_new_frame && cur_stopped_q);
      cover_full_burst : cover (ar_fire && (arlen == 8'd15));
    end
  end

  // unused outputs
  logic unused;
  assign unused = ^{rresp};

endmodule

module fetch_fv
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 2,
    parameter int unsigned MAX_WIDTH = 128,
    parameter int unsigned BURST_BEATS = BURST_MAX_BEATS,
    parameter int unsigned MIN_LINES = 1,
    parameter int unsigned MAX_LINES = 3,
    parameter int unsigned BASE_W = 14,
    parameter int unsigned FRAME_MIN_WIDTH = MIN_WIDTH,
    parameter int unsigned FRAME_MAX_WIDTH = MAX_WIDTH,
    parameter bit PROGRESS = 1'b0,
    parameter int unsigned PROGRESS_LIMIT = 60
) (
    input logic                    clk,
    input logic                    reset,
    input logic                    start,
    input logic [MODEL_ADDR_W-1:0] start_base,
    input logic [     COORD_W-1:0] start_width,
    input logic [     COORD_W-1:0] start_height,
    input logic [ FRAME_SEQ_W-1:0] start_seq,
    input logic                    start_geom,
    input logic                    start_prev_cut,
    input logic                    cut,
    input logic                    eng_ready,
    input egb_fence_t              fence,
    input logic                    arready,
    input logic                    rvalid,
    input logic [             1:0] rresp
);

  localparam int unsigned REC_CNT_W = 16;
  localparam int unsigned OUT_W = 4;
  localparam int unsigned BURST_RECS = BURST_BEATS * RECS_PER_BEAT;

  // reset at any clock, the memory side with it
  logic powered_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    powered_q <= 1'b1;
  end

  assign rst_n = powered_q && !reset;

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
  logic take;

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
      .MAX_WIDTH        (MAX_WIDTH),
      .BURST_BEATS      (BURST_BEATS)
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
  // the frame's registers change hands when the fetch takes its held start
  assign take = u_dut.start_take;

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

  // frame sizes the fetch supports, scaled to the harness
  always_comb begin
    if (start) begin
      assume (start_base[MODEL_ADDR_W-1:BASE_W] == '0);
      assume (!start_width[0] && (start_width >= COORD_W'(FRAME_MIN_WIDTH)) &&
              (start_width <= COORD_W'(FRAME_MAX_WIDTH)));
      assume ((start_height >= COORD_W'(MIN_LINES)) && (start_height <= COORD_W'(MAX_LINES)));
    end
  end

  // reference: the start held and the frame taken, by the fetch's take
  logic snap_q;
  logic [MODEL_ADDR_W-1:0] held_base_q;
  logic [PAIR_W-1:0] held_pairs_q;
  logic [REC_CNT_W-1:0] held_total_q;
  logic [REC_CNT_W-1:0] start_total;
  logic cut_since_take_q;
  logic had_q;
  logic [MODEL_ADDR_W-1:0] cur_base_q;
  logic [PAIR_W-1:0] cur_pairs_q;
  logic [REC_CNT_W-1:0] cur_total_q;
  logic [REC_CNT_W-1:0] cur_next_q;
  logic cur_stopped_q;
  logic cur_one_more_q;

  always_comb begin
    start_total = '0;
    for (int line = 0; line < MAX_LINES; line++) begin
      if (COORD_W'(line) < start_height) begin
        start_total = start_total + REC_CNT_W'(start_width[COORD_W-1:1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      held_base_q <= {start_base[MODEL_ADDR_W-1:6], 6'd0};
      held_pairs_q <= start_width[COORD_W-1:1];
      held_total_q <= start_total;
    end
    if (take) begin
      cur_base_q <= held_base_q;
      cur_pairs_q <= held_pairs_q;
      cur_total_q <= held_total_q;
    end
  end

  // expected burst: the next records of the frame, up to a whole burst, the 4 KB page or the end
  logic [MODEL_ADDR_W-1:0] want_addr;
  logic [REC_CNT_W-1:0] want_left;
  logic [REC_CNT_W-1:0] want_page_beats;
  logic [REC_CNT_W-1:0] want_beats;
  logic [REC_CNT_W-1:0] want_next;
  logic cur_active;

  always_comb begin
    want_addr = cur_base_q + MODEL_ADDR_W'({cur_next_q, 5'd0});
    want_left = (cur_total_q - cur_next_q + 1'b1) >> 1;
    want_page_beats = REC_CNT_W'(7'd64 - {1'b0, want_addr[11:6]});
    want_beats = want_left;
    if (want_page_beats < want_beats) begin
      want_beats = want_page_beats;
    end
    if (REC_CNT_W'(BURST_BEATS) < want_beats) begin
      want_beats = REC_CNT_W'(BURST_BEATS);
    end
    want_next = cur_next_q + (want_beats << 1);
    if (want_next > cur_total_q) begin
      want_next = cur_total_q;
    end
  end

  assign cur_active = had_q && (cur_next_q < cur_total_q) && (!cur_stopped_q || cur_one_more_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= 1'b0;
      had_q <= 1'b0;
      cut_since_take_q <= 1'b0;
      cur_next_q <= '0;
      cur_stopped_q <= 1'b0;
      cur_one_more_q <= 1'b0;
    end else begin
      if (start) begin
        snap_q <= 1'b1;
      end
      if (cut) begin
        cut_since_take_q <= 1'b1;
      end else if (take) begin
        cut_since_take_q <= 1'b0;
      end
      if (take) begin
        had_q <= 1'b1;
        cur_next_q <= '0;
        cur_stopped_q <= 1'b0;
        cur_one_more_q <= 1'b0;
      end else if (cut) begin
        cur_stopped_q <= 1'b1;
        cur_one_more_q <= arvalid && !arready;
        if (ar_fire) begin
          cur_next_q <= want_next;
        end
      end else if (ar_fire) begin
        cur_next_q <= want_next;
        cur_one_more_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      read_expected : assert (!arvalid || cur_active);
      read_in_order : assert (!arvalid || (araddr == want_addr));
      read_length : assert (!arvalid || (9'(arlen) + 9'd1 == 9'(want_beats)));
      read_no_4k_cross : assert (!arvalid || ((arlen < 8'(BURST_BEATS)) &&
          ((13'(araddr[11:0]) + 13'({arlen, 6'd0}) + 13'd64) <= 13'(BOUNDARY_BYTES))));
      read_outstanding : assert (mem_bursts_q <= OUT_W'(FETCH_OUTSTANDING));
      read_attributes : assert ((arid == MODEL_ARID) && (arsize == 3'd6) && (arburst == 2'b01) &&
          !arlock && (arcache == 4'b0011) && (arprot == 3'b000) && (arqos == 4'd0));
      // a start after a cut frame takes effect only once that frame's cut has arrived
      start_after_cut : assert (!(take && u_dut.start_prev_cut_q) || cut_since_take_q);
    end
  end

  // one frame after reset with a responsive memory and engine
  logic started_q;
  logic [7:0] since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      since_start_q <= '0;
    end else begin
      started_q <= started_q || start;
      if (start || (started_q && (since_start_q != '1))) begin
        since_start_q <= since_start_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (PROGRESS) begin
      assume (!reset);
      assume (arready && eng_ready && !cut && !start_prev_cut);
      assume (rvalid == (mem_bursts_q != '0));
      assume (!start || !started_q);
      if (rst_n && started_q && (since_start_q >= 8'(PROGRESS_LIMIT))) begin
        frame_drained : assert (fetch_idle && had_q && (cur_next_q >= cur_total_q));
      end
    end
  end

`ifdef FETCH_COVERS
  // reachability
  always_comb begin
    if (rst_n) begin
      cover_page_split : cover (ar_fire && (want_page_beats < want_left) &&
          (want_page_beats < REC_CNT_W'(BURST_BEATS)));
      cover_after_cut : cover (ar_fire && (cur_next_q == '0) && u_dut.start_prev_cut_q);
      cover_one_more : cover (ar_fire && cur_stopped_q);
      cover_full_burst : cover (ar_fire && (arlen == 8'(BURST_BEATS - 1)));
      cover_frame_end : cover (ar_fire && (want_next == cur_total_q) && cur_total_q[0]);
    end
  end
`endif

`ifdef FETCH_HELPERS
  // the reference against the fetch's registers
  localparam int unsigned NREC_W = $clog2(BURST_RECS + 1);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned PAGE_W = $clog2(BOUNDARY_BYTES / REC_BYTES + 1);

  logic [COORD_W-1:0] frame_pairs;
  logic [COORD_W-1:0] pos_recs;
  logic [COORD_W-1:0] frame_total;
  logic [COORD_W-1:0] held_total;

  assign frame_pairs = COORD_W'(u_dut.frame_pairs_q);
  assign pos_recs = u_dut.pos_pair_q + u_dut.pos_line_q * frame_pairs;
  assign frame_total = frame_pairs * (u_dut.frame_last_line_q + 1'b1);
  assign held_total = COORD_W'(u_dut.start_pairs_q) * u_dut.start_height_q;

  always_comb begin
    if (rst_n) begin
      snap_held : assert (snap_q || !u_dut.start_held_q);
      snap_same : assert (!snap_q || ((held_base_q == u_dut.start_base_q) &&
          (held_pairs_q == u_dut.start_pairs_q) && (held_total_q == REC_CNT_W'(held_total)) &&
          (u_dut.start_base_q[MODEL_ADDR_W-1:BASE_W] == '0) &&
          (COORD_W'(u_dut.start_pairs_q) >= COORD_W'(FRAME_MIN_WIDTH / 2)) &&
          (COORD_W'(u_dut.start_pairs_q) <= COORD_W'(FRAME_MAX_WIDTH / 2)) &&
          (u_dut.start_height_q >= COORD_W'(MIN_LINES)) &&
          (u_dut.start_height_q <= COORD_W'(MAX_LINES))));
      frame_had : assert (had_q == u_dut.had_frame_q);
      frame_same : assert (!had_q || ((cur_pairs_q == u_dut.frame_pairs_q) &&
          (cur_total_q == REC_CNT_W'(frame_total)) &&
          (cur_base_q[MODEL_ADDR_W-1:BASE_W] == '0) && (cur_base_q[5:0] == '0) &&
          (frame_pairs >= COORD_W'(FRAME_MIN_WIDTH / 2)) &&
          (frame_pairs <= COORD_W'(FRAME_MAX_WIDTH / 2)) &&
          (u_dut.frame_last_line_q < COORD_W'(MAX_LINES)) &&
          (u_dut.frame_last_line_q + 1'b1 >= COORD_W'(MIN_LINES))));
      frame_started : assert (had_q || (!u_dut.reading_q && !u_dut.ar_valid_q &&
          (u_dut.seq_state_q == 3'd0) && (cur_next_q == '0)));
      cut_seen : assert (u_dut.cut_seen_q == cut_since_take_q);
      seq_state_range : assert (u_dut.seq_state_q <= 3'd6);
      issue_valid : assert ((u_dut.seq_state_q == 3'd6) == u_dut.ar_valid_q);
      reading_busy : assert (!u_dut.reading_q || (u_dut.seq_state_q != 3'd0));
      reading_ref : assert (u_dut.reading_q == (had_q && !cur_stopped_q && (cur_next_q < cur_total_q)));
      issue_ref : assert (!u_dut.ar_valid_q || cur_active);
      one_more_ref : assert (!cur_one_more_q || (cur_stopped_q && u_dut.ar_valid_q));
      stopped_ref : assert (!cur_stopped_q || !u_dut.ar_valid_q || cur_one_more_q);

      // position of the sequencer in its frame
      pos_next : assert (!had_q || (COORD_W'(cur_next_q) == pos_recs) ||
          ((cur_next_q == cur_total_q) && (pos_recs == frame_total)));
      pos_range : assert (!had_q ||
          ((u_dut.pos_line_q <= u_dut.frame_last_line_q) && (u_dut.pos_pair_q < frame_pairs)) ||
          ((u_dut.pos_line_q == u_dut.frame_last_line_q + 1'b1) && (u_dut.pos_pair_q == '0) &&
           !u_dut.reading_q && !u_dut.ar_valid_q));
      pos_even : assert (!(u_dut.reading_q || u_dut.ar_valid_q) || !pos_recs[0]);
      pos_addr : assert (!had_q || (u_dut.pos_addr_q == cur_base_q + MODEL_ADDR_W'({pos_recs, 5'd0})));

      // the sequencer's registers against its position, from the step that sets each
      if (u_dut.seq_state_q >= 3'd2) begin
        calc_cap : assert ((u_dut.cap_recs_q == ((u_dut.page_left < PAGE_W'(BURST_RECS)) ?
            NREC_W'(u_dut.page_left) : NREC_W'(BURST_RECS))) &&
            (u_dut.line_left_q == frame_pairs - u_dut.pos_pair_q) &&
            (u_dut.on_last_line_q == (u_dut.pos_line_q == u_dut.frame_last_line_q)) &&
            (u_dut.pos_page_next_q == u_dut.pos_addr_q[MODEL_ADDR_W-1:12] + 1'b1));
      end
      if (u_dut.seq_state_q >= 3'd3) begin
        calc_len : assert (u_dut.burst_recs_q == ((u_dut.on_last_line_q &&
            (u_dut.line_left_q < COORD_W'(u_dut.cap_recs_q))) ?
            NREC_W'(u_dut.line_left_q) : u_dut.cap_recs_q));
      end
      if (u_dut.seq_state_q >= 3'd4) begin
        calc_pos : assert ((u_dut.burst_pair_end_q == u_dut.pos_pair_q + COORD_W'(u_dut.burst_recs_q)) &&
            (u_dut.burst_frame_end_q == (u_dut.on_last_line_q &&
             (COORD_W'(u_dut.burst_recs_q) == u_dut.line_left_q))) &&
            (u_dut.burst_next_addr_q == u_dut.pos_addr_q + MODEL_ADDR_W'({u_dut.burst_recs_q, 5'd0})) &&
            (u_dut.ar_addr_q == u_dut.pos_addr_q) &&
            (u_dut.ar_beats_q == BEAT_W'((u_dut.burst_recs_q + 1'b1) >> 1)) &&
            (u_dut.ar_single_q == u_dut.burst_recs_q[0]));
      end
      if (u_dut.seq_state_q >= 3'd5) begin
        calc_line : assert ((u_dut.burst_pair_end_q > frame_pairs) ?
            ((u_dut.burst_last_line_q == u_dut.pos_line_q + 1'b1) &&
             (u_dut.burst_next_pair_q == u_dut.burst_pair_end_q - frame_pairs) &&
             (u_dut.burst_next_line_q == u_dut.pos_line_q + 1'b1)) :
            (u_dut.burst_pair_end_q == frame_pairs) ?
            ((u_dut.burst_last_line_q == u_dut.pos_line_q) && (u_dut.burst_next_pair_q == '0) &&
             (u_dut.burst_next_line_q == u_dut.pos_line_q + 1'b1)) :
            ((u_dut.burst_last_line_q == u_dut.pos_line_q) &&
             (u_dut.burst_next_pair_q == u_dut.burst_pair_end_q) &&
             (u_dut.burst_next_line_q == u_dut.pos_line_q)));
      end

      // read bursts on the port
      port_bursts : assert (OUT_W'(u_dut.outstanding) == mem_bursts_q);
      port_room : assert (!u_dut.ar_valid_q || (mem_bursts_q < OUT_W'(FETCH_OUTSTANDING)));
    end
  end
`endif

  // unused outputs
  logic unused;
  assign unused = ^{fetch_valid, fetch_rec, rresp, start_seq, start_geom, rready};

endmodule

module fetch_fence_fv
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 2,
    parameter int unsigned BURST_BEATS = 2,
    parameter int unsigned MAX_WIDTH = 16,
    parameter int unsigned FRAME_MIN_WIDTH = 8,
    parameter int unsigned FRAME_MAX_WIDTH = MAX_WIDTH,
    parameter int unsigned MAX_LINES = 2,
    parameter int unsigned BASE_W = 13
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
    input logic                    rlast,
    input logic [             1:0] rresp
);

  // reset at any clock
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

  // frame sizes the fetch supports, scaled to the harness
  always_comb begin
    if (start) begin
      assume (start_base[MODEL_ADDR_W-1:BASE_W] == '0);
      assume (!start_width[0] && (start_width >= COORD_W'(FRAME_MIN_WIDTH)) &&
              (start_width <= COORD_W'(FRAME_MAX_WIDTH)));
      assume ((start_height >= COORD_W'(1)) && (start_height <= COORD_W'(MAX_LINES)));
    end
  end

  fetch_fence_lemma #(
      .MAX_LINES(MAX_LINES)
  ) u_lemma (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .start_base  (start_base),
      .start_width (start_width),
      .start_height(start_height),
      .start_seq   (start_seq),
      .start_geom  (start_geom),
      .take        (u_dut.start_take),
      .arvalid     (arvalid),
      .araddr      (araddr),
      .arlen       (arlen),
      .fence       (fence)
  );

`ifdef FENCE_COVERS
  // reachability of each way through the gate
  logic burst_fenced;
  logic burst_lines_only;

  assign burst_fenced = arvalid && arready && u_lemma.frame_fenced_q;
  assign burst_lines_only = burst_fenced && !u_lemma.shown_ahead_q && !u_lemma.shown_closed_q;

  // a frame read unfenced after a bypass run, and the frame after it
  logic run_frame_q;
  logic after_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_frame_q <= 1'b0;
      after_run_q <= 1'b0;
    end else if (u_dut.start_take) begin
      run_frame_q <= u_lemma.had_q && !u_lemma.take_fenced;
      after_run_q <= run_frame_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover_lines_open : cover (burst_lines_only && !fence.closed && (u_lemma.last_line == '0));
      cover_line_straddle : cover (burst_lines_only && (u_lemma.last_line != '0) &&
          (u_lemma.first_rec < 16'(u_lemma.frame_pairs_q)));
      cover_closed_geom : cover (burst_fenced && u_lemma.frame_geom_q && !u_lemma.shown_ahead_q);
      cover_ahead : cover (burst_fenced && u_lemma.shown_ahead_q && !u_lemma.shown_closed_q &&
          (u_lemma.shown_lines_q == '0));
      cover_unfenced_run : cover (arvalid && arready && !u_lemma.frame_fenced_q && u_lemma.had_q &&
          (u_lemma.frame_seq_q == u_lemma.before_seq_q));
      cover_after_run : cover (burst_fenced && after_run_q);
    end
  end
`endif

`ifdef FENCE_HELPERS
  // the lemma's bookkeeping against the fetch's registers
  localparam int unsigned BURST_RECS = BURST_BEATS * RECS_PER_BEAT;
  localparam int unsigned NREC_W = $clog2(BURST_RECS + 1);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned PAGE_W = $clog2(BOUNDARY_BYTES / REC_BYTES + 1);

  logic snap_q;
  logic [COORD_W-1:0] frame_pairs;
  logic [COORD_W-1:0] pos_recs;
  logic [COORD_W-1:0] frame_total;
  logic allowed_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= 1'b0;
    end else if (start) begin
      snap_q <= 1'b1;
    end
  end

  assign frame_pairs = COORD_W'(u_dut.frame_pairs_q);
  assign pos_recs = u_dut.pos_pair_q + u_dut.pos_line_q * frame_pairs;
  assign frame_total = frame_pairs * (u_dut.frame_last_line_q + 1'b1);
  assign allowed_burst = !u_lemma.frame_fenced_q || u_lemma.shown_ahead_q ||
      u_lemma.shown_closed_q || (!u_lemma.frame_geom_q &&
      (u_lemma.shown_lines_q > u_dut.burst_last_line_q));

  always_comb begin
    if (rst_n) begin
      snap_held : assert (snap_q || !u_dut.start_held_q);
      snap_same : assert (!snap_q || ((u_lemma.held_base_q == u_dut.start_base_q) &&
          (u_lemma.held_pairs_q == u_dut.start_pairs_q) &&
          (u_lemma.held_height_q == u_dut.start_height_q) &&
          (u_lemma.held_seq_q == u_dut.start_seq_q) && (u_lemma.held_geom_q == u_dut.start_geom_q) &&
          (u_dut.start_base_q[MODEL_ADDR_W-1:BASE_W] == '0) &&
          (COORD_W'(u_dut.start_pairs_q) >= COORD_W'(FRAME_MIN_WIDTH / 2)) &&
          (COORD_W'(u_dut.start_pairs_q) <= COORD_W'(FRAME_MAX_WIDTH / 2)) &&
          (u_dut.start_height_q >= COORD_W'(1)) && (u_dut.start_height_q <= COORD_W'(MAX_LINES))));
      frame_order : assert ((u_lemma.had_q == u_dut.had_frame_q) &&
          (u_lemma.frame_seq_q == u_dut.frame_seq_q) && (u_lemma.before_seq_q == u_dut.prev_seq_q) &&
          (u_lemma.frame_fenced_q == u_dut.prev_valid_q) && (u_lemma.seen_q == u_dut.fence_seen_q));
      frame_same : assert (!u_dut.had_frame_q || ((u_lemma.frame_pairs_q == u_dut.frame_pairs_q) &&
          (u_lemma.frame_height_q == u_dut.frame_last_line_q + 1'b1) &&
          (u_lemma.frame_geom_q == u_dut.wait_closed_q) &&
          (u_lemma.frame_base_q[MODEL_ADDR_W-1:BASE_W] == '0) && (u_lemma.frame_base_q[5:0] == '0) &&
          (frame_pairs >= COORD_W'(FRAME_MIN_WIDTH / 2)) &&
          (frame_pairs <= COORD_W'(FRAME_MAX_WIDTH / 2)) &&
          (u_dut.frame_last_line_q < COORD_W'(MAX_LINES))));
      frame_started : assert (u_dut.had_frame_q || (!u_dut.reading_q && !u_dut.ar_valid_q &&
          (u_dut.seq_state_q == 3'd0)));
      seq_state_range : assert (u_dut.seq_state_q <= 3'd6);
      issue_valid : assert ((u_dut.seq_state_q == 3'd6) == u_dut.ar_valid_q);
      reading_busy : assert (!u_dut.reading_q || (u_dut.seq_state_q != 3'd0));
      busy_started : assert ((u_dut.seq_state_q == 3'd0) || u_dut.had_frame_q);

      // position of the sequencer in its frame
      pos_range : assert (!u_dut.had_frame_q ||
          ((u_dut.pos_line_q <= u_dut.frame_last_line_q) && (u_dut.pos_pair_q < frame_pairs)) ||
          ((u_dut.pos_line_q == u_dut.frame_last_line_q + 1'b1) && (u_dut.pos_pair_q == '0) &&
           !u_dut.reading_q && !u_dut.ar_valid_q && (u_dut.seq_state_q == 3'd0)));
      pos_even : assert (!(u_dut.reading_q || u_dut.ar_valid_q) || !pos_recs[0]);
      pos_addr : assert (!u_dut.had_frame_q ||
          (u_dut.pos_addr_q == u_lemma.frame_base_q + MODEL_ADDR_W'({pos_recs, 5'd0})));

      // the sequencer's registers against its position, from the step that sets each
      if (u_dut.seq_state_q >= 3'd2) begin
        calc_cap : assert ((u_dut.cap_recs_q == ((u_dut.page_left < PAGE_W'(BURST_RECS)) ?
            NREC_W'(u_dut.page_left) : NREC_W'(BURST_RECS))) &&
            (u_dut.line_left_q == frame_pairs - u_dut.pos_pair_q) &&
            (u_dut.on_last_line_q == (u_dut.pos_line_q == u_dut.frame_last_line_q)));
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
            (u_dut.ar_beats_q == BEAT_W'((u_dut.burst_recs_q + 1'b1) >> 1)));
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

      // the gate against what the fence has shown
      gate_shown : assert (!((u_dut.seq_state_q == 3'd5) && u_dut.fence_ok_q) || allowed_burst);
      issue_shown : assert (!u_dut.ar_valid_q || allowed_burst);
    end
  end
`endif

  // unused outputs
  logic unused;
  assign unused = ^{fetch_valid, fetch_rec, fetch_idle, arid, arsize, arburst, arlock, arcache,
                    arprot, arqos, rready};

endmodule

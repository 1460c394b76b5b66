module egb_fetch
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 8,
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    /* verilator lint_on VARHIDDEN */
    // a burst may run into the next line only, so a frame is at least one burst of pairs wide
    parameter int unsigned BURST_BEATS = BURST_MAX_BEATS
) (
    input logic clk,
    input logic rst_n,

    input logic      fc_fetch_start,
    input egb_snap_t fc_fetch_snap,
    input logic      fc_fetch_prev_cut,
    input logic      eng_fetch_cut,

    output logic           fetch_eng_valid,
    input  logic           fetch_eng_ready,
    output egb_fetch_rec_t fetch_eng_rec,

    input  egb_fence_t wb_fetch_fence,
    output logic       fetch_fc_idle,

    output logic                    m_axi_model_arvalid,
    input  logic                    m_axi_model_arready,
    output logic [  MODEL_ID_W-1:0] m_axi_model_arid,
    output logic [MODEL_ADDR_W-1:0] m_axi_model_araddr,
    output logic [             7:0] m_axi_model_arlen,
    output logic [             2:0] m_axi_model_arsize,
    output logic [             1:0] m_axi_model_arburst,
    output logic                    m_axi_model_arlock,
    output logic [             3:0] m_axi_model_arcache,
    output logic [             2:0] m_axi_model_arprot,
    output logic [             3:0] m_axi_model_arqos,

    input  logic                    m_axi_model_rvalid,
    output logic                    m_axi_model_rready,
    input  logic [  MODEL_ID_W-1:0] m_axi_model_rid,
    input  logic [MODEL_DATA_W-1:0] m_axi_model_rdata,
    input  logic [             1:0] m_axi_model_rresp,
    input  logic                    m_axi_model_rlast
);

  localparam int unsigned BUF_WORDS = 2 ** $clog2((MAX_WIDTH + 3) / 4);
  localparam int unsigned PTR_W = $clog2(BUF_WORDS);
  localparam int unsigned USED_W = PTR_W + 1;
  localparam int unsigned OUT_W = $clog2(FETCH_OUTSTANDING + 1);
  // two more for bursts whose last beat waits in the slice, and a power of two keeps the
  // fifo's pointers inside its array
  localparam int unsigned TRACK_DEPTH = 2 ** $clog2(FETCH_OUTSTANDING + 2);
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned BURST_RECS = BURST_BEATS * RECS_PER_BEAT;
  localparam int unsigned PAGE_RECS = BOUNDARY_BYTES / REC_BYTES;
  localparam int unsigned NREC_W = $clog2(BURST_RECS + 1);
  localparam int unsigned PAGE_W = $clog2(PAGE_RECS + 1);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned HOLD_DEPTH = 4;
  localparam int unsigned HOLD_PTR_W = $clog2(HOLD_DEPTH);
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned SIDE_W = 2;

  if ((BURST_BEATS == 0) || (BURST_BEATS > BURST_MAX_BEATS) || (BURST_BEATS > BUF_WORDS)) begin : g_burst_bad
    $error("BURST_BEATS must lie between 1 and both BURST_MAX_BEATS and the buffer words");
  end

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_CALC_CAP,
    SEQ_CALC_LEN,
    SEQ_CALC_POS,
    SEQ_CALC_LINE,
    SEQ_GATE,
    SEQ_ISSUE
  } seq_state_e;

  // one R beat as the slice holds it
  typedef struct packed {
    logic                    last;
    logic                    err;
    logic [MODEL_DATA_W-1:0] data;
  } r_beat_t;

  // held start
  logic                               start_held_q;
  logic                               start_prev_cut_q;
  logic           [ MODEL_ADDR_W-1:0] start_base_q;
  logic           [       PAIR_W-1:0] start_pairs_q;
  logic           [      COORD_W-1:0] start_height_q;
  logic           [  FRAME_SEQ_W-1:0] start_seq_q;
  logic                               start_geom_q;
  logic                               cut_seen_q;
  logic                               start_take;
  logic                               start_follows;

  // frame being read
  logic                               reading_q;
  logic                               had_frame_q;
  logic                               prev_valid_q;
  logic           [  FRAME_SEQ_W-1:0] prev_seq_q;
  logic           [  FRAME_SEQ_W-1:0] frame_seq_q;
  logic                               wait_closed_q;
  logic           [       PAIR_W-1:0] frame_pairs_q;
  logic           [      COORD_W-1:0] frame_last_line_q;

  // burst sequencer
  seq_state_e                         seq_state_q;
  seq_state_e                         seq_state_d;
  logic           [ MODEL_ADDR_W-1:0] pos_addr_q;
  logic           [      COORD_W-1:0] pos_pair_q;
  logic           [      COORD_W-1:0] pos_line_q;
  logic           [MODEL_ADDR_W-13:0] pos_page_next_q;
  logic           [       NREC_W-1:0] cap_recs_q;
  logic           [      COORD_W-1:0] line_left_q;
  logic                               on_last_line_q;
  logic           [       NREC_W-1:0] burst_recs_q;
  logic           [      COORD_W-1:0] burst_pair_end_q;
  logic           [      COORD_W-1:0] burst_last_line_q;
  logic           [      COORD_W-1:0] burst_next_pair_q;
  logic           [      COORD_W-1:0] burst_next_line_q;
  logic           [ MODEL_ADDR_W-1:0] burst_next_addr_q;
  logic                               burst_frame_end_q;
  logic                               fence_ok_q;
  logic                               fence_seen_q;
  logic                               fence_ok;
  logic           [  FRAME_SEQ_W-1:0] fence_ahead;
  logic                               space_ok;
  logic                               slot_ok;
  logic                               ar_go;
  logic                               ar_fire;
  logic           [ MODEL_ADDR_W-1:0] ar_addr_q;
  logic           [       BEAT_W-1:0] ar_beats_q;
  logic                               ar_single_q;
  logic                               ar_valid_q;
  logic           [       PAGE_W-1:0] page_left;
  logic           [              7:0] page_low_sum;

  // read channel
  r_beat_t                            r_port_beat;
  logic                               r_slice_push_ready;
  logic                               r_slice_valid;
  r_beat_t                            r_slice_beat;
  logic           [              1:0] r_slice_count;
  logic                               r_fire;
  logic                               r_last_fire;
  logic                               r_dropping;
  logic                               r_keep;
  logic           [        OUT_W-1:0] outstanding;
  logic                               r_port_last_fire;
  logic           [      TRACK_W-1:0] track_count;
  logic           [          OUT_W:0] outstanding_next;
  logic           [          OUT_W:0] drop_bursts_q;
  logic                               track_single;
  logic                               track_push_ready;
  logic                               track_pop_valid;

  // buffer accounting, in words
  logic           [       USED_W-1:0] used_q;
  logic           [       USED_W-1:0] reserved_q;
  logic           [       USED_W-1:0] stored_q;
  logic           [       USED_W-1:0] reserved_d;
  logic           [        PTR_W-1:0] wr_ptr_q;
  logic           [        PTR_W-1:0] rd_ptr_q;
  logic           [        PTR_W-1:0] wr_ptr_d;

  // buffer ram
  logic                               ram_req;
  logic                               ram_write;
  logic           [        PTR_W-1:0] ram_addr;
  logic           [ MODEL_DATA_W-1:0] ram_rdata;
  logic           [       SIDE_W-1:0] side_wdata;
  logic           [       SIDE_W-1:0] side_rdata;
  logic                               ram_read;
  logic                               r_open_q;
  logic                               ram_read_q;

  // delivery registers
  egb_fetch_rec_t                     hold_q             [HOLD_DEPTH];
  logic           [   HOLD_PTR_W-1:0] hold_wr_q;
  logic           [   HOLD_PTR_W-1:0] hold_rd_q;
  logic           [   HOLD_CNT_W-1:0] hold_count_q;
  logic           [     HOLD_CNT_W:0] hold_committed;
  logic                               hold_push;
  logic                               hold_push_two;
  logic                               hold_pop;
  egb_fetch_rec_t                     word_rec_lo;
  egb_fetch_rec_t                     word_rec_hi;

  // fixed attributes
  assign m_axi_model_arid = MODEL_ARID;
  assign m_axi_model_arsize = 3'd6;
  assign m_axi_model_arburst = 2'b01;
  assign m_axi_model_arlock = 1'b0;
  assign m_axi_model_arcache = 4'b0011;
  assign m_axi_model_arprot = 3'b000;
  assign m_axi_model_arqos = 4'd0;
  assign m_axi_model_arvalid = ar_valid_q;
  assign m_axi_model_araddr = ar_addr_q;
  assign m_axi_model_arlen = 8'(ar_beats_q - 1'b1);

  // start and cut
  assign start_take = start_held_q && (start_prev_cut_q ? cut_seen_q : !reading_q) &&
      (seq_state_q == SEQ_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_held_q     <= 1'b0;
      start_prev_cut_q <= 1'b0;
      cut_seen_q       <= 1'b0;
    end else begin
      if (fc_fetch_start) begin
        start_held_q     <= 1'b1;
        start_prev_cut_q <= fc_fetch_prev_cut;
      end else if (start_take) begin
        start_held_q <= 1'b0;
      end
      // a cut belongs to the frame read when it arrives, so every start forgets it, also one
      // after a bypass frame that does not wait for a cut
      if (eng_fetch_cut) begin
        cut_seen_q <= 1'b1;
      end else if (start_take) begin
        cut_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fc_fetch_start) begin
      start_base_q   <= {fc_fetch_snap.cfg.model_base[MODEL_ADDR_W-1:6], 6'd0};
      start_pairs_q  <= fc_fetch_snap.cfg.width[COORD_W-1:1];
      start_height_q <= fc_fetch_snap.cfg.height;
      start_seq_q    <= fc_fetch_snap.seq;
      start_geom_q   <= fc_fetch_snap.geom_change;
    end
  end

  // frame state
  // A start that does not follow the last frame read ends a bypass run. The
  // frame controller starts it only once every earlier frame has closed, so
  // it reads without the fence, which is then trusted again as after reset.
  // The fence still shows the frame before the run, whose sequence number
  // can alias with the new one.
  assign start_follows = (start_seq_q == frame_seq_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q     <= 1'b0;
      had_frame_q   <= 1'b0;
      prev_valid_q  <= 1'b0;
      prev_seq_q    <= '0;
      frame_seq_q   <= '0;
      wait_closed_q <= 1'b0;
    end else begin
      if (start_take) begin
        reading_q     <= 1'b1;
        had_frame_q   <= 1'b1;
        prev_valid_q  <= had_frame_q && start_follows;
        prev_seq_q    <= frame_seq_q;
        frame_seq_q   <= start_seq_q;
        wait_closed_q <= start_geom_q;
      end else if (eng_fetch_cut || (ar_fire && burst_frame_end_q)) begin
        reading_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      frame_pairs_q     <= start_pairs_q;
      frame_last_line_q <= start_height_q - 1'b1;
    end
  end

  // burst sequencer
  assign page_left = PAGE_W'(PAGE_RECS) - PAGE_W'(pos_addr_q[11:5]);
  assign page_low_sum = {1'b0, pos_addr_q[11:5]} + 8'(burst_recs_q);

  always_comb begin
    seq_state_d = seq_state_q;
    unique case (seq_state_q)
      SEQ_IDLE: begin
        if (start_take) begin
          seq_state_d = SEQ_CALC_CAP;
        end
      end
      SEQ_CALC_CAP: seq_state_d = reading_q ? SEQ_CALC_LEN : SEQ_IDLE;
      SEQ_CALC_LEN: seq_state_d = reading_q ? SEQ_CALC_POS : SEQ_IDLE;
      SEQ_CALC_POS: seq_state_d = reading_q ? SEQ_CALC_LINE : SEQ_IDLE;
      SEQ_CALC_LINE: seq_state_d = reading_q ? SEQ_GATE : SEQ_IDLE;
      SEQ_GATE: begin
        if (!reading_q) begin
          seq_state_d = SEQ_IDLE;
        end else if (ar_go) begin
          seq_state_d = SEQ_ISSUE;
        end
      end
      SEQ_ISSUE: begin
        if (ar_fire) begin
          seq_state_d = (burst_frame_end_q || !reading_q || eng_fetch_cut) ? SEQ_IDLE : SEQ_CALC_CAP;
        end
      end
      default: seq_state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_IDLE;
      ar_valid_q  <= 1'b0;
      fence_ok_q  <= 1'b0;
    end else begin
      seq_state_q <= seq_state_d;
      if (ar_go || ar_fire) begin
        ar_valid_q <= ar_go;
      end
      fence_ok_q <= (seq_state_q == SEQ_GATE) && fence_ok;
    end
  end

  // position, lengths and the burst after this one
  always_ff @(posedge clk) begin
    if (start_take) begin
      pos_addr_q <= start_base_q;
      pos_pair_q <= '0;
      pos_line_q <= '0;
    end else if (ar_fire) begin
      pos_addr_q <= burst_next_addr_q;
      pos_pair_q <= burst_next_pair_q;
      pos_line_q <= burst_next_line_q;
    end

    if (seq_state_q == SEQ_CALC_CAP) begin
      cap_recs_q <= (page_left < PAGE_W'(BURST_RECS)) ? NREC_W'(page_left) : NREC_W'(BURST_RECS);
      line_left_q <= COORD_W'(frame_pairs_q) - pos_pair_q;
      on_last_line_q <= (pos_line_q == frame_last_line_q);
      pos_page_next_q <= pos_addr_q[MODEL_ADDR_W-1:12] + 1'b1;
    end

    if (seq_state_q == SEQ_CALC_LEN) begin
      if (on_last_line_q && (line_left_q < COORD_W'(cap_recs_q))) begin
        burst_recs_q <= NREC_W'(line_left_q);
      end else begin
        burst_recs_q <= cap_recs_q;
      end
    end

    if (seq_state_q == SEQ_CALC_POS) begin
      burst_pair_end_q <= pos_pair_q + COORD_W'(burst_recs_q);
      burst_frame_end_q <= on_last_line_q && (COORD_W'(burst_recs_q) == line_left_q);
      burst_next_addr_q <= page_low_sum[7] ?
          {pos_page_next_q, 12'd0} : {pos_addr_q[MODEL_ADDR_W-1:12], page_low_sum[6:0], 5'd0};
      ar_addr_q <= pos_addr_q;
      ar_beats_q <= BEAT_W'((burst_recs_q + 1'b1) >> 1);
      ar_single_q <= burst_recs_q[0];
    end

    if (seq_state_q == SEQ_CALC_LINE) begin
      if (burst_pair_end_q > COORD_W'(frame_pairs_q)) begin
        burst_last_line_q <= pos_line_q + 1'b1;
        burst_next_pair_q <= burst_pair_end_q - COORD_W'(frame_pairs_q);
        burst_next_line_q <= pos_line_q + 1'b1;
      end else if (burst_pair_end_q == COORD_W'(frame_pairs_q)) begin
        burst_last_line_q <= pos_line_q;
        burst_next_pair_q <= '0;
        burst_next_line_q <= pos_line_q + 1'b1;
      end else begin
        burst_last_line_q <= pos_line_q;
        burst_next_pair_q <= burst_pair_end_q;
        burst_next_line_q <= pos_line_q;
      end
    end
  end

  // fence gate, one cycle behind the fence, which only moves forward
  // the registered result is used from the second gate cycle on, after the
  // burst's last line has settled
  // the fence leaves reset looking like a closed frame 0, so it counts only
  // once a frame has opened at the writeback since the last frame read
  // without it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_seen_q <= 1'b0;
    end else if (start_take && !(had_frame_q && start_follows)) begin
      fence_seen_q <= 1'b0;
    end else if (!wb_fetch_fence.closed) begin
      fence_seen_q <= 1'b1;
    end
  end

  assign fence_ahead = wb_fetch_fence.seq - prev_seq_q;
  assign fence_ok = !prev_valid_q || (fence_seen_q && (
      ((fence_ahead != '0) && !fence_ahead[FRAME_SEQ_W-1]) ||
      ((fence_ahead == '0) && wb_fetch_fence.closed) ||
      ((fence_ahead == '0) && !wait_closed_q && (wb_fetch_fence.lines_done > burst_last_line_q))));

  assign space_ok = (used_q <= USED_W'(BUF_WORDS - BURST_BEATS));
  assign slot_ok = (outstanding < OUT_W'(FETCH_OUTSTANDING));
  assign ar_go = (seq_state_q == SEQ_GATE) && reading_q && !eng_fetch_cut && !ar_valid_q &&
      fence_ok_q && space_ok && slot_ok;
  assign ar_fire = ar_valid_q && m_axi_model_arready;

  // bursts in flight on the port, counted down as their last beat enters the slice
  assign r_port_last_fire = m_axi_model_rvalid && m_axi_model_rready && m_axi_model_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (ar_fire != r_port_last_fire) begin
      outstanding <= ar_fire ? outstanding + 1'b1 : outstanding - 1'b1;
    end
  end

  // bursts not yet out of the slice, so the slice adds two entries
  egb_fifo #(
      .WIDTH(1),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_fire),
      .push_ready(track_push_ready),
      .push_data (ar_single_q),
      .pop_valid (track_pop_valid),
      .pop_ready (r_last_fire),
      .pop_data  (track_single),
      .count     (track_count)
  );

  // read data, refused while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q <= 1'b0;
    end else begin
      r_open_q <= 1'b1;
    end
  end

  // R is registered at the port and the rest of the unit reads the slice. Two entries keep the
  // port at one beat per clock while rready comes from flops alone.
  assign r_port_beat.last = m_axi_model_rlast;
  assign r_port_beat.err  = m_axi_model_rresp[1];
  assign r_port_beat.data = m_axi_model_rdata;

  egb_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(2)
  ) u_r_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_model_rvalid && r_open_q),
      .push_ready(r_slice_push_ready),
      .push_data (r_port_beat),
      .pop_valid (r_slice_valid),
      .pop_ready (!ram_read),
      .pop_data  (r_slice_beat),
      .count     (r_slice_count)
  );

  assign m_axi_model_rready = r_open_q && r_slice_push_ready;

  assign ram_read = (stored_q != '0) && (hold_committed <= (HOLD_CNT_W + 1)'(HOLD_DEPTH - 2));
  assign r_fire = r_slice_valid && !ram_read;
  assign r_last_fire = r_fire && r_slice_beat.last;
  assign r_dropping = (drop_bursts_q != '0);
  assign r_keep = r_fire && !r_dropping;
  assign outstanding_next = (OUT_W + 1)'(track_count) + (OUT_W + 1)'(ar_fire) -
      (OUT_W + 1)'(r_last_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_bursts_q <= '0;
    end else if (eng_fetch_cut) begin
      drop_bursts_q <= outstanding_next + (OUT_W + 1)'(ar_valid_q && !ar_fire);
    end else if (r_last_fire && r_dropping) begin
      drop_bursts_q <= drop_bursts_q - 1'b1;
    end
  end

  // buffer accounting
  assign reserved_d = reserved_q + (ar_go ? USED_W'(ar_beats_q) : '0) - USED_W'(r_fire);
  assign wr_ptr_d   = wr_ptr_q + PTR_W'(r_keep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      stored_q   <= '0;
      used_q     <= '0;
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
    end else begin
      reserved_q <= reserved_d;
      wr_ptr_q   <= wr_ptr_d;
      if (eng_fetch_cut) begin
        stored_q <= '0;
        used_q   <= reserved_d;
        rd_ptr_q <= wr_ptr_d;
      end else begin
        stored_q <= stored_q + USED_W'(r_keep) - USED_W'(ram_read);
        used_q <= used_q + (ar_go ? USED_W'(ar_beats_q) : '0) - USED_W'(r_fire && r_dropping) -
            USED_W'(ram_read);
        if (ram_read) begin
          rd_ptr_q <= rd_ptr_q + 1'b1;
        end
      end
    end
  end

  // buffer ram, a beat per word
  assign ram_write  = r_keep;
  assign ram_req    = r_keep || ram_read;
  assign ram_addr   = r_keep ? wr_ptr_q : rd_ptr_q;
  assign side_wdata = {r_slice_beat.last && track_single, r_slice_beat.err};

  egb_ram_1p #(
      .WIDTH(MODEL_DATA_W),
      .DEPTH(BUF_WORDS)
  ) u_buffer (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(r_slice_beat.data),
      .rdata(ram_rdata)
  );

  egb_ram_1p #(
      .WIDTH(SIDE_W),
      .DEPTH(BUF_WORDS)
  ) u_buffer_side (
      .clk  (clk),
      .req  (ram_req),
      .write(ram_write),
      .addr (ram_addr),
      .wdata(side_wdata),
      .rdata(side_rdata)
  );

  // delivery
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_q <= 1'b0;
    end else begin
      ram_read_q <= ram_read && !eng_fetch_cut;
    end
  end

  assign word_rec_lo.err = side_rdata[0];
  assign word_rec_lo.rec = egb_record_t'(ram_rdata[REC_W-1:0]);
  assign word_rec_hi.err = side_rdata[0];
  assign word_rec_hi.rec = egb_record_t'(ram_rdata[MODEL_DATA_W-1:REC_W]);

  assign hold_push = ram_read_q && !eng_fetch_cut;
  assign hold_push_two = hold_push && !side_rdata[1];
  assign hold_pop = fetch_eng_valid && fetch_eng_ready;
  assign hold_committed = (HOLD_CNT_W + 1)'(hold_count_q) + (ram_read_q ? (HOLD_CNT_W + 1)'(2) : '0);

  always_ff @(posedge clk) begin
    if (hold_push) begin
      hold_q[hold_wr_q] <= word_rec_lo;
    end
    if (hold_push_two) begin
      hold_q[hold_wr_q+1'b1] <= word_rec_hi;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wr_q    <= '0;
      hold_rd_q    <= '0;
      hold_count_q <= '0;
    end else if (eng_fetch_cut) begin
      hold_rd_q    <= hold_wr_q;
      hold_count_q <= '0;
    end else begin
      hold_wr_q <= hold_wr_q + (hold_push_two ? HOLD_PTR_W'(2) : HOLD_PTR_W'(hold_push));
      hold_rd_q <= hold_rd_q + HOLD_PTR_W'(hold_pop);
      hold_count_q <= hold_count_q + (hold_push_two ? HOLD_CNT_W'(2) : HOLD_CNT_W'(hold_push)) -
          HOLD_CNT_W'(hold_pop);
    end
  end

  assign fetch_eng_valid = (hold_count_q != '0);
  assign fetch_eng_rec = hold_q[hold_rd_q];

  assign fetch_fc_idle = !start_held_q && !reading_q && (seq_state_q == SEQ_IDLE) &&
      (track_count == '0) && (used_q == '0) && !ram_read_q && (hold_count_q == '0);

  // unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{m_axi_model_rid, m_axi_model_rresp[0], track_push_ready, r_slice_count,
                           track_pop_valid, wb_fetch_fence.open, fc_fetch_snap.invalidate, fc_fetch_snap.cfg};

endmodule

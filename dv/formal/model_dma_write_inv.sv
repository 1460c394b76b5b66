  localparam int unsigned INV_LEN_W = $clog2(BURST_MAX_BEATS);
  localparam int unsigned INV_BQ_DEPTH = WB_WRITES_MAX + 4;
  localparam int unsigned SUM_W = CNT_W + 2;

  typedef struct packed {
    logic                    marker;
    logic [MODEL_ADDR_W-7:0] beat_addr;
    logic [INV_LEN_W-1:0]    len;
    logic                    half;
    logic [COORD_W-1:0]      lines;
    logic                    tail;
    logic                    frame_end;
    logic                    tag;
    logic [FRAME_SEQ_W-1:0]  seq;
  } awq_entry_t;

  typedef struct packed {
    logic                   marker;
    logic [COORD_W-1:0]     lines;
    logic                   tail;
    logic                   frame_end;
    logic                   tag;
    logic [FRAME_SEQ_W-1:0] seq;
  } bq_entry_t;

  // queue slot of a place behind the head, without a division
  function automatic logic [7:0] wrap(logic [7:0] pointer, int unsigned place, int unsigned depth);
    return ((pointer + 8'(place)) >= 8'(depth)) ? (pointer + 8'(place) - 8'(depth)) :
        (pointer + 8'(place));
  endfunction

  // queue entries by their place behind the head
  awq_entry_t awq_entry[WB_AWQ_DEPTH];
  logic [WB_AWQ_DEPTH-1:0] awq_live;
  bq_entry_t bq_entry[INV_BQ_DEPTH];
  logic [INV_BQ_DEPTH-1:0] bq_live;

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_place
    assign awq_entry[place] = u_writeback.u_aw_queue.mem_q[wrap(u_writeback.u_aw_queue.rd_ptr_q,
        place, WB_AWQ_DEPTH)];
    assign awq_live[place] = (place < 32'(u_writeback.u_aw_queue.count_q));
  end

  for (genvar place = 0; place < INV_BQ_DEPTH; place++) begin : g_bq_place
    assign bq_entry[place] = u_writeback.u_b_queue.mem_q[wrap(u_writeback.u_b_queue.rd_ptr_q,
        place, INV_BQ_DEPTH)];
    assign bq_live[place] = (place < 32'(u_writeback.u_b_queue.count_q));
  end

  // frame ends passed on and not yet closed
  logic [ID_W:0] ends_pending;

  always_comb begin
    ends_pending = (ID_W + 1)'(u_writeback.beat_valid_q && u_writeback.beat_end_q) +
        (ID_W + 1)'(u_writeback.beat_end_only_q) + (ID_W + 1)'(u_writeback.close_pending_q);
    for (int place = 0; place < WB_AWQ_DEPTH; place++) begin
      ends_pending = ends_pending + (ID_W + 1)'(awq_live[place] && awq_entry[place].frame_end);
    end
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      ends_pending = ends_pending + (ID_W + 1)'(bq_live[place] && bq_entry[place].frame_end);
    end
  end

  // queue pointers
  always_comb begin
    if (rst_n) begin
      inv_awq_pointers : assert ((u_writeback.u_aw_queue.count_q <= WB_AWQ_DEPTH) &&
          (u_writeback.u_aw_queue.rd_ptr_q < WB_AWQ_DEPTH) &&
          (8'(u_writeback.u_aw_queue.wr_ptr_q) == wrap(u_writeback.u_aw_queue.rd_ptr_q,
          u_writeback.u_aw_queue.count_q, WB_AWQ_DEPTH)));
      inv_bq_pointers : assert ((u_writeback.u_b_queue.count_q <= INV_BQ_DEPTH) &&
          (u_writeback.u_b_queue.rd_ptr_q < INV_BQ_DEPTH) &&
          (8'(u_writeback.u_b_queue.wr_ptr_q) == wrap(u_writeback.u_b_queue.rd_ptr_q,
          u_writeback.u_b_queue.count_q, INV_BQ_DEPTH)));
    end
  end

  // credits and burst queue room
  always_comb begin
    if (rst_n) begin
      inv_credits : assert ((credits_q <= 8'(WB_CREDITS)) &&
          (credits_q + 8'(wb_credit) == 8'(u_writeback.credits_out_q)));
      inv_entries : assert (32'(u_writeback.awq_count) + 32'(u_writeback.beat_occupied) +
          32'(u_writeback.credits_out_q) <= WB_AWQ_DEPTH);
    end
  end

  // frame pointers of the environment
  always_comb begin
    if (rst_n) begin
      inv_close_behind_start : assert (ID_W'(start_id_q - close_id_q) <= ID_W'(FRAMES));
      inv_send_behind_start : assert (ID_W'(start_id_q - send_id_q) <=
          ID_W'(start_id_q - close_id_q));
      inv_take_behind_send : assert (ID_W'(start_id_q - take_id_q) <=
          ID_W'(start_id_q - send_id_q));
      inv_ends_pending : assert ((ID_W + 1)'(ID_W'(send_id_q - close_id_q)) == ends_pending);
      inv_take_count : assert ((take_id_q == start_id_q) ? (take_count_q == '0) :
          (frame_cut_q[slot(take_id_q)] ? (take_count_q <= frame_final_q[slot(take_id_q)] + 1'b1) :
          (take_count_q < frame_total_q[slot(take_id_q)])));
      inv_open_frame : assert (!fc_open_q || !frame_cut_q[slot(last_id)]);
      inv_send_count : assert ((send_id_q != take_id_q) || (send_count_q <= take_count_q));
      inv_send_limit : assert ((send_id_q == start_id_q) ? (send_count_q == '0) :
          (frame_cut_q[slot(send_id_q)] ? (send_count_q <= sent_total(send_id_q) + 1'b1) :
          (send_count_q < frame_total_q[slot(send_id_q)])));
    end
  end

  // frames started and not yet closed hold a geometry that a start allows
  logic [COORD_W-1:0] frame_lines_q[RING];

  always_ff @(posedge clk) begin
    if (start_model) begin
      frame_lines_q[slot(start_id_q)] <= start_height;
    end
  end

  for (genvar age = 0; age < FRAMES; age++) begin : g_open_frame
    logic [ID_W-1:0] id;
    logic open;
    logic [CNT_W-1:0] total;

    assign id = close_id_q + ID_W'(age);
    assign open = (age < 32'(ID_W'(start_id_q - close_id_q)));

    always_comb begin
      total = '0;
      for (int line = 0; line < MAX_LINES; line++) begin
        if (COORD_W'(line) < frame_lines_q[slot(id)]) begin
          total = total + CNT_W'(frame_pairs_q[slot(id)]);
        end
      end
    end

    always_comb begin
      if (rst_n && open) begin
        inv_frame_geometry : assert ((frame_base_q[slot(id)][5:0] == '0) &&
            (frame_base_q[slot(id)][MODEL_ADDR_W-1:BASE_W] == '0) &&
            (32'(frame_pairs_q[slot(id)]) >= FRAME_MIN_WIDTH / 2) &&
            (32'(frame_pairs_q[slot(id)]) <= FRAME_MAX_WIDTH / 2) &&
            (frame_lines_q[slot(id)] >= 1) && (frame_lines_q[slot(id)] <= COORD_W'(MAX_LINES)) &&
            (frame_total_q[slot(id)] == total));
        inv_frame_cut : assert (!frame_cut_q[slot(id)] || ((frame_final_q[slot(id)] != '0) &&
            (frame_final_q[slot(id)] <= frame_total_q[slot(id)]) &&
            ((frame_final_q[slot(id)] != frame_total_q[slot(id)]) || frame_half_q[slot(id)])));
      end
    end
  end

  // write chain: beats issued on AW, queued as bursts, held by the builder and the beat stage
  localparam int unsigned BEAT_W = MODEL_ADDR_W - 6;

  function automatic logic [CNT_W-1:0] total_beats(logic [ID_W-1:0] id);
    return CNT_W'((sent_total(id) + 1'b1) >> 1);
  endfunction

  function automatic logic [ID_W-1:0] age_of(logic [ID_W-1:0] id);
    return ID_W'(id - close_id_q);
  endfunction

  // beats a frame has formed so far
  function automatic logic [CNT_W-1:0] formed(logic [ID_W-1:0] id);
    return (id != send_id_q) ? total_beats(id) : CNT_W'(send_count_q >> 1);
  endfunction

  // beats a frame has issued on AW, as the write pointer counts them
  function automatic logic [CNT_W-1:0] issued(logic [ID_W-1:0] id);
    return (age_of(id) < age_of(write_id_q)) ? total_beats(id) :
        ((id == write_id_q) ? write_next_q : '0);
  endfunction

  function automatic logic [BEAT_W-1:0] base_beat(logic [ID_W-1:0] id);
    return frame_base_q[slot(id)][MODEL_ADDR_W-1:6];
  endfunction

  logic stage_end;
  logic [ID_W-1:0] resp_ends;
  logic [ID_W-1:0] awq_id[WB_AWQ_DEPTH];
  logic [CNT_W-1:0] awq_before[WB_AWQ_DEPTH];
  logic [ID_W-1:0] build_id;
  logic [CNT_W-1:0] build_before;
  logic [CNT_W-1:0] build_beats;
  logic [ID_W-1:0] head_id;

  assign stage_end = (u_writeback.beat_valid_q && u_writeback.beat_end_q) ||
      u_writeback.beat_end_only_q;
  assign build_beats = u_writeback.build_open_q ? CNT_W'(u_writeback.build_len_q) + 1'b1 : '0;

  always_comb begin
    resp_ends = ID_W'(u_writeback.close_pending_q);
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      resp_ends = resp_ends + ID_W'(bq_live[place] && bq_entry[place].frame_end);
    end
  end

  // frame and beat offset of every queued burst, from the frame ends ahead of it
  always_comb begin
    awq_id[0] = close_id_q + resp_ends;
    awq_before[0] = '0;
    for (int place = 1; place < WB_AWQ_DEPTH; place++) begin
      awq_id[place] = awq_id[place-1] + ID_W'(awq_entry[place-1].frame_end);
      awq_before[place] = awq_entry[place-1].frame_end ? '0 : awq_before[place-1] +
          (awq_entry[place-1].marker ? '0 : CNT_W'(awq_entry[place-1].len) + 1'b1);
    end
    build_id = awq_id[0];
    build_before = '0;
    for (int place = 0; place < WB_AWQ_DEPTH; place++) begin
      if (awq_live[place]) begin
        build_id = awq_id[place] + ID_W'(awq_entry[place].frame_end);
        build_before = awq_entry[place].frame_end ? '0 : awq_before[place] +
            (awq_entry[place].marker ? '0 : CNT_W'(awq_entry[place].len) + 1'b1);
      end
    end
    head_id = awq_live[0] ? awq_id[0] : build_id;
  end

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_chain
    always_comb begin
      if (rst_n && awq_live[place]) begin
        inv_awq_marker : assert (!awq_entry[place].marker || awq_entry[place].frame_end);
        inv_awq_addr : assert (awq_entry[place].marker || (awq_entry[place].beat_addr ==
            base_beat(awq_id[place]) + BEAT_W'(issued(awq_id[place]) + awq_before[place])));
        inv_awq_fit : assert (awq_entry[place].marker || (SUM_W'(issued(awq_id[place])) +
            SUM_W'(awq_before[place]) + SUM_W'(awq_entry[place].len) + 1'b1 <=
            SUM_W'(formed(awq_id[place]))));
        inv_awq_end : assert (!awq_entry[place].frame_end || ((awq_id[place] != send_id_q) &&
            (SUM_W'(issued(awq_id[place])) + SUM_W'(awq_before[place]) +
            (awq_entry[place].marker ? '0 : SUM_W'(awq_entry[place].len) + 1'b1) ==
            SUM_W'(total_beats(awq_id[place])))));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_write_window : assert (age_of(write_id_q) <= age_of(send_id_q));
      inv_resp_written : assert ((resp_ends == '0) || (age_of(aw_id) >= resp_ends));
      inv_stage_frame : assert (send_id_q == build_id + ID_W'(stage_end));
      inv_stage_one : assert (!(u_writeback.beat_valid_q && u_writeback.beat_end_only_q));
      inv_stage_idle : assert (!stage_end || ((send_count_q == '0) && !u_writeback.half_valid_q));
      inv_half : assert (u_writeback.half_valid_q == send_count_q[0]);
      inv_rec_slot : assert ((send_count_q == '0) || (u_writeback.rec_slot_q ==
          {base_beat(send_id_q), 1'b0} + (BEAT_W + 1)'(send_count_q)));
      inv_build_addr : assert (!u_writeback.build_open_q || (u_writeback.build_addr_q ==
          base_beat(build_id) + BEAT_W'(issued(build_id) + build_before)));
      inv_beat_addr : assert (!u_writeback.beat_valid_q || (u_writeback.beat_addr_q ==
          base_beat(build_id) + BEAT_W'(issued(build_id) + build_before + build_beats)));
      inv_build_sum : assert (SUM_W'(issued(build_id)) + SUM_W'(build_before) +
          SUM_W'(build_beats) + SUM_W'(u_writeback.beat_valid_q) == SUM_W'(formed(build_id)));
      inv_write_next : assert (write_next_q <= formed(write_id_q));
      inv_write_lag : assert (age_of(head_id) <= age_of(write_id_q) + 1'b1);
    end
  end

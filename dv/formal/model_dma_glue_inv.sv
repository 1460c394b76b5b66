  // the writeback's queues, walker and fence in the frames of this harness
  localparam int unsigned GLUE_BQ_DEPTH = WB_WRITES_MAX + 4;
  localparam int unsigned GLUE_AWQ_DEPTH = WB_AWQ_DEPTH;
  localparam int unsigned GLUE_BEAT_W = MODEL_ADDR_W - 6;
  localparam int unsigned WOUT_W = 5;

  function automatic logic [FRAME_SEQ_W-1:0] seq_of(logic [ID_W-1:0] id);
    return u_read.u_dma.frame_seq_q[slot(id)];
  endfunction

  function automatic logic [GLUE_BEAT_W-1:0] base_of(logic [ID_W-1:0] id);
    return u_read.u_dma.frame_base_q[slot(id)][MODEL_ADDR_W-1:6];
  endfunction

  // records of whole lines, and records up to the end of a beat
  function automatic logic [REC_CNT_W-1:0] line_recs(logic [ID_W-1:0] id, logic [COORD_W-1:0] lines);
    return REC_CNT_W'(lines) * REC_CNT_W'(u_read.u_dma.frame_pairs_q[slot(id)]);
  endfunction

  function automatic logic [REC_CNT_W-1:0] beat_recs(logic [ID_W-1:0] id, logic [GLUE_BEAT_W-1:0] beat);
    return REC_CNT_W'({GLUE_BEAT_W'(beat - base_of(id)) + 1'b1, 1'b0});
  endfunction

  function automatic logic [REC_CNT_W-1:0] total_of(logic [ID_W-1:0] id);
    return REC_CNT_W'(u_read.u_dma.frame_total_q[slot(id)]);
  endfunction

  // beats a frame has issued on AW
  function automatic logic [7:0] issued_of(logic [ID_W-1:0] id);
    logic [7:0] sent;
    sent = u_read.u_dma.frame_cut_q[slot(id)] ?
        (u_read.u_dma.frame_final_q[slot(id)] - 8'(u_read.u_dma.frame_half_q[slot(id)])) :
        u_read.u_dma.frame_total_q[slot(id)];
    if (ID_W'(u_read.u_dma.start_id_q - id) > ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.write_id_q)) begin
      return 8'((sent + 1'b1) >> 1);
    end
    return (id == u_read.u_dma.write_id_q) ? u_read.u_dma.write_next_q : '0;
  endfunction

  logic [ID_W-1:0] bq_id[GLUE_BQ_DEPTH];
  logic [WOUT_W-1:0] bq_writes[GLUE_BQ_DEPTH];
  logic [WOUT_W-1:0] bq_writes_all;
  logic [ID_W-1:0] wb_fence_id;
  logic [ID_W-1:0] glue_build_id;
  logic fence_in_ring;
  logic stage_busy;

  always_comb begin
    bq_id[0] = u_read.u_dma.close_id_q + ID_W'(u_read.u_dma.u_writeback.close_pending_q);
    bq_writes[0] = '0;
    for (int place = 1; place < GLUE_BQ_DEPTH; place++) begin
      bq_id[place] = bq_id[place-1] + ID_W'(u_read.u_dma.bq_entry[place-1].frame_end);
      bq_writes[place] = bq_writes[place-1] + WOUT_W'(!u_read.u_dma.bq_entry[place-1].marker);
    end
    bq_writes_all = '0;
    for (int place = 0; place < GLUE_BQ_DEPTH; place++) begin
      bq_writes_all = bq_writes_all + WOUT_W'(u_read.u_dma.bq_live[place] &&
          !u_read.u_dma.bq_entry[place].marker);
    end
  end

  assign wb_fence_id = u_read.u_dma.close_id_q - ID_W'(u_read.u_dma.u_writeback.fence_closed_q);
  assign glue_build_id = u_read.u_dma.build_id;
  assign fence_in_ring = (ID_W'(u_read.u_dma.start_id_q - wb_fence_id) <= ID_W'(FRAMES));
  assign stage_busy = u_read.u_dma.u_writeback.beat_valid_q ||
      u_read.u_dma.u_writeback.beat_end_only_q || u_read.u_dma.u_writeback.build_open_q;

  // sequence numbers and tags
  for (genvar place = 0; place < GLUE_AWQ_DEPTH; place++) begin : g_glue_awq
    always_comb begin
      if (rst_n && u_read.u_dma.awq_live[place]) begin
        glue_awq_seq : assert ((u_read.u_dma.awq_entry[place].seq == seq_of(u_read.u_dma.awq_id[place])) &&
            (u_read.u_dma.awq_entry[place].tag == !u_read.u_dma.awq_id[place][0]));
        glue_awq_lines : assert (u_read.u_dma.awq_entry[place].marker ||
            ((line_recs(u_read.u_dma.awq_id[place], u_read.u_dma.awq_entry[place].lines) <=
            beat_recs(u_read.u_dma.awq_id[place], u_read.u_dma.awq_entry[place].beat_addr +
            GLUE_BEAT_W'(u_read.u_dma.awq_entry[place].len))) &&
            (line_recs(u_read.u_dma.awq_id[place], u_read.u_dma.awq_entry[place].lines) <=
            total_of(u_read.u_dma.awq_id[place]))));
      end
    end
  end

  for (genvar place = 0; place < GLUE_BQ_DEPTH; place++) begin : g_glue_bq
    always_comb begin
      if (rst_n && u_read.u_dma.bq_live[place]) begin
        glue_bq_frame : assert (u_read.u_dma.bq_entry[place].frame_end ?
            (ID_W'(bq_id[place] - u_read.u_dma.close_id_q) <
            ID_W'(u_read.u_dma.send_id_q - u_read.u_dma.close_id_q)) :
            ((ID_W'(bq_id[place] - u_read.u_dma.close_id_q) <
            ID_W'(u_read.u_dma.send_id_q - u_read.u_dma.close_id_q)) ||
            ((bq_id[place] == u_read.u_dma.send_id_q) && (u_read.u_dma.send_count_q != '0))));
        glue_bq_marker : assert (!u_read.u_dma.bq_entry[place].marker ||
            u_read.u_dma.bq_entry[place].frame_end);
        glue_bq_seq : assert ((u_read.u_dma.bq_entry[place].seq == seq_of(bq_id[place])) &&
            (u_read.u_dma.bq_entry[place].tag == !bq_id[place][0]));
        glue_bq_lines : assert (u_read.u_dma.bq_entry[place].marker ||
            ((line_recs(bq_id[place], u_read.u_dma.bq_entry[place].lines) <= total_of(bq_id[place])) &&
            (line_recs(bq_id[place], u_read.u_dma.bq_entry[place].lines) <=
            REC_CNT_W'({issued_of(bq_id[place]), 1'b0}))));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      glue_writes : assert (u_read.u_dma.writes_q == bq_writes_all);
      glue_intake_seq : assert ((u_read.u_dma.send_count_q == '0) ||
          ((u_read.u_dma.u_writeback.frame_seq_q == seq_of(u_read.u_dma.send_id_q)) &&
          (u_read.u_dma.u_writeback.frame_tag_q == !u_read.u_dma.send_id_q[0])));
      glue_intake_open : assert (u_read.u_dma.u_writeback.frame_open_q ==
          (u_read.u_dma.send_count_q != '0));
      glue_intake_idle : assert ((u_read.u_dma.send_count_q != '0) ||
          (u_read.u_dma.u_writeback.frame_tag_q == u_read.u_dma.send_id_q[0]));
      glue_stage_seq : assert (!stage_busy ||
          ((u_read.u_dma.u_writeback.beat_seq_q == seq_of(glue_build_id)) &&
          (u_read.u_dma.u_writeback.beat_tag_q == !glue_build_id[0])));
      glue_send_origin : assert ((u_read.u_dma.send_count_q != '0) ||
          ((u_read.u_dma.send_x_q == '0) && (u_read.u_dma.send_y_q == '0)));
      glue_send_position : assert ((u_read.u_dma.send_id_q == u_read.u_dma.start_id_q) ||
          ((u_read.u_dma.send_x_q < COORD_W'(u_read.u_dma.frame_pairs_q[slot(u_read.u_dma.send_id_q)])) &&
          (line_recs(u_read.u_dma.send_id_q, u_read.u_dma.send_y_q) + REC_CNT_W'(u_read.u_dma.send_x_q) ==
          REC_CNT_W'(u_read.u_dma.send_count_q))));
      glue_half_lines : assert (!u_read.u_dma.u_writeback.half_valid_q ||
          (line_recs(u_read.u_dma.send_id_q, u_read.u_dma.u_writeback.half_lines_q) <=
          REC_CNT_W'(u_read.u_dma.send_count_q)));
      glue_beat_lines : assert (!u_read.u_dma.u_writeback.beat_valid_q ||
          ((line_recs(glue_build_id, u_read.u_dma.u_writeback.beat_lines_q) <=
          beat_recs(glue_build_id, u_read.u_dma.u_writeback.beat_addr_q)) &&
          (line_recs(glue_build_id, u_read.u_dma.u_writeback.beat_lines_q) <= total_of(glue_build_id))));
      glue_build_lines : assert (!u_read.u_dma.u_writeback.build_open_q ||
          ((line_recs(glue_build_id, u_read.u_dma.u_writeback.build_lines_q) <=
          beat_recs(glue_build_id, u_read.u_dma.u_writeback.build_addr_q +
          GLUE_BEAT_W'(u_read.u_dma.u_writeback.build_len_q))) &&
          (line_recs(glue_build_id, u_read.u_dma.u_writeback.build_lines_q) <= total_of(glue_build_id))));
      glue_walker : assert ((u_read.u_dma.u_writeback.reported_q <= u_read.u_dma.u_writeback.target_q) &&
          (!u_read.u_dma.u_writeback.fence_closed_q ||
          (u_read.u_dma.u_writeback.reported_q == u_read.u_dma.u_writeback.target_q)) &&
          !(u_read.u_dma.u_writeback.close_pending_q && u_read.u_dma.u_writeback.fence_closed_q) &&
          (u_read.u_dma.u_writeback.fence_open_q == !u_read.u_dma.u_writeback.fence_closed_q));
      glue_fence_reset : assert (u_read.u_dma.u_writeback.fence_valid_q ||
          (u_read.u_dma.u_writeback.fence_closed_q && !u_read.u_dma.u_writeback.close_pending_q &&
          (u_read.u_dma.u_writeback.reported_q == '0) && (u_read.u_dma.u_writeback.target_q == '0) &&
          (u_read.u_dma.u_writeback.fence_seq_q == '0) && !moved_q));
      // the walker passes the issued records by one line only for a cut line it reported at closure
      glue_fence_frame : assert (!u_read.u_dma.u_writeback.fence_valid_q ||
          ((u_read.u_dma.u_writeback.fence_tag_q == !wb_fence_id[0]) && (!fence_in_ring ||
          ((u_read.u_dma.u_writeback.fence_seq_q == seq_of(wb_fence_id)) &&
          (line_recs(wb_fence_id, u_read.u_dma.u_writeback.target_q) <= total_of(wb_fence_id)) &&
          ((line_recs(wb_fence_id, u_read.u_dma.u_writeback.target_q) <=
          REC_CNT_W'({issued_of(wb_fence_id), 1'b0})) ||
          ((u_read.u_dma.u_writeback.close_pending_q || u_read.u_dma.u_writeback.fence_closed_q) &&
          !u_read.u_dma.u_writeback.pending_err_q && (u_read.u_dma.u_writeback.target_q != '0) &&
          (line_recs(wb_fence_id, u_read.u_dma.u_writeback.target_q - 1'b1) <=
          REC_CNT_W'({issued_of(wb_fence_id), 1'b0}))))))));
      // the held error belongs to a line that the fence frame has
      glue_pending_err : assert (!u_read.u_dma.u_writeback.pending_err_q ||
          (u_read.u_dma.u_writeback.fence_valid_q && !u_read.u_dma.u_writeback.fence_closed_q &&
          (!fence_in_ring || (line_recs(wb_fence_id, u_read.u_dma.u_writeback.target_q) <
          total_of(wb_fence_id)))));
      glue_fence_sent : assert (u_read.u_dma.u_writeback.fence_closed_q ||
          ((u_read.u_dma.close_id_q != u_read.u_dma.start_id_q) &&
          ((u_read.u_dma.close_id_q != u_read.u_dma.send_id_q) || (u_read.u_dma.send_count_q != '0))));
    end
  end

  // frame totals of whole lines, from the fence frame to the last frame started
  function automatic logic whole_lines(logic [ID_W-1:0] id);
    logic whole;
    whole = 1'b0;
    for (int lines = 1; lines <= MAX_LINES; lines++) begin
      whole = whole || (total_of(id) == line_recs(id, COORD_W'(lines)));
    end
    return whole;
  endfunction

  logic whole_ok;

  always_comb begin
    whole_ok = !u_read.u_dma.u_writeback.fence_valid_q || !fence_in_ring || whole_lines(wb_fence_id);
    for (int age = 1; age <= FRAMES; age++) begin
      if (ID_W'(age) <= ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q)) begin
        whole_ok = whole_ok && whole_lines(u_read.u_dma.start_id_q - ID_W'(age));
      end
    end
  end

  // Items of one frame complete lines in order, from the walker's target on. An item that ends
  // on a line end completes a line more than the item before, and one that ends inside a line
  // ends inside the frame.
  function automatic logic lines_step(logic [ID_W-1:0] id, logic [COORD_W-1:0] floor,
                                      logic [COORD_W-1:0] lines, logic tail);
    return (lines >= floor) && (tail || (lines > floor)) &&
        (!tail || (line_recs(id, lines) < total_of(id)));
  endfunction

  logic lines_ok;

  always_comb begin
    logic [ID_W-1:0] cur_id;
    logic [COORD_W-1:0] floor;
    lines_ok = 1'b1;
    cur_id = wb_fence_id;
    floor = u_read.u_dma.u_writeback.target_q;
    for (int place = 0; place < GLUE_BQ_DEPTH; place++) begin
      if (u_read.u_dma.bq_live[place] && !u_read.u_dma.bq_entry[place].marker) begin
        if (bq_id[place] != cur_id) begin
          floor = '0;
        end
        lines_ok = lines_ok && lines_step(bq_id[place], floor, u_read.u_dma.bq_entry[place].lines,
            u_read.u_dma.bq_entry[place].tail);
        cur_id = bq_id[place];
        floor = u_read.u_dma.bq_entry[place].lines;
      end
    end
    for (int place = 0; place < GLUE_AWQ_DEPTH; place++) begin
      if (u_read.u_dma.awq_live[place] && !u_read.u_dma.awq_entry[place].marker) begin
        if (u_read.u_dma.awq_id[place] != cur_id) begin
          floor = '0;
        end
        lines_ok = lines_ok && lines_step(u_read.u_dma.awq_id[place], floor,
            u_read.u_dma.awq_entry[place].lines, u_read.u_dma.awq_entry[place].tail);
        cur_id = u_read.u_dma.awq_id[place];
        floor = u_read.u_dma.awq_entry[place].lines;
      end
    end
    if (u_read.u_dma.u_writeback.build_open_q) begin
      if (glue_build_id != cur_id) begin
        floor = '0;
      end
      lines_ok = lines_ok && lines_step(glue_build_id, floor, u_read.u_dma.u_writeback.build_lines_q,
          u_read.u_dma.u_writeback.build_tail_q);
      cur_id = glue_build_id;
      floor = u_read.u_dma.u_writeback.build_lines_q;
    end
    if (u_read.u_dma.u_writeback.beat_valid_q) begin
      if (glue_build_id != cur_id) begin
        floor = '0;
      end
      lines_ok = lines_ok && lines_step(glue_build_id, floor, u_read.u_dma.u_writeback.beat_lines_q,
          u_read.u_dma.u_writeback.beat_tail_q);
      cur_id = glue_build_id;
      floor = u_read.u_dma.u_writeback.beat_lines_q;
    end
    if (u_read.u_dma.u_writeback.half_valid_q) begin
      if (u_read.u_dma.send_id_q != cur_id) begin
        floor = '0;
      end
      lines_ok = lines_ok && lines_step(u_read.u_dma.send_id_q, floor,
          u_read.u_dma.u_writeback.half_lines_q, !u_read.u_dma.u_writeback.half_eol_q);
    end
  end

  always_comb begin
    if (rst_n) begin
      glue_whole_lines : assert (whole_ok);
      glue_lines_order : assert (lines_ok);
    end
  end

  // items of the owing frame ahead of the watched beat hold no frame end and no line past it
  logic glue_owed_ahead_ok;
  logic glue_owed_found;

  always_comb begin
    glue_owed_ahead_ok = 1'b1;
    glue_owed_found = !u_read.u_dma.owed_aw_q;
    for (int place = 0; place < GLUE_BQ_DEPTH; place++) begin
      if (u_read.u_dma.bq_live[place] && (bq_id[place] == owed_id)) begin
        if (u_read.u_dma.owed_aw_q && !u_read.u_dma.bq_entry[place].marker &&
            (bq_writes[place] == u_read.u_dma.owed_ahead_q)) begin
          glue_owed_found = 1'b1;
        end else if (!u_read.u_dma.owed_aw_q || (bq_writes[place] < u_read.u_dma.owed_ahead_q) ||
            ((bq_writes[place] == u_read.u_dma.owed_ahead_q) && u_read.u_dma.bq_entry[place].marker)) begin
          glue_owed_ahead_ok = glue_owed_ahead_ok && !u_read.u_dma.bq_entry[place].frame_end &&
              (line_recs(owed_id, u_read.u_dma.bq_entry[place].lines) <= owed_rec);
        end
      end
    end
  end

  always_comb begin
    if (rst_n && u_read.u_dma.owed_q) begin
      glue_owed_bq : assert (glue_owed_ahead_ok && glue_owed_found);
      glue_owed_walker : assert ((wb_fence_id != owed_id) || !u_read.u_dma.u_writeback.fence_valid_q ||
          (!u_read.u_dma.u_writeback.fence_closed_q && !u_read.u_dma.u_writeback.close_pending_q &&
          (line_recs(owed_id, u_read.u_dma.u_writeback.target_q) <= owed_rec)));
    end
  end

  // a burst left over after a cut lies beyond the records its frame passes on
  logic [ID_W-1:0] glue_read_id;
  logic [7:0] glue_read_sent;

  assign glue_read_id = u_read.u_dma.read_id_q;
  assign glue_read_sent = u_read.u_dma.frame_final_q[slot(glue_read_id)] -
      8'(u_read.u_dma.frame_half_q[slot(glue_read_id)]);

  always_comb begin
    if (rst_n) begin
      glue_read_extra : assert (!u_read.u_dma.read_extra_q ||
          ((ID_W'(u_read.u_dma.start_id_q - glue_read_id) <= ID_W'(2)) &&
          u_read.u_dma.frame_cut_q[slot(glue_read_id)] &&
          (u_read.u_dma.frame_final_q[slot(glue_read_id)] != '0) &&
          (u_read.u_dma.frame_final_q[slot(glue_read_id)] <=
          u_read.u_dma.frame_total_q[slot(glue_read_id)]) &&
          ((u_read.u_dma.frame_final_q[slot(glue_read_id)] !=
          u_read.u_dma.frame_total_q[slot(glue_read_id)]) ||
          u_read.u_dma.frame_half_q[slot(glue_read_id)]) &&
          (u_read.u_dma.read_next_q >= 8'((glue_read_sent + 1'b1) >> 1))));
    end
  end

  // queue slot of a place behind the head, without a division
  function automatic logic [7:0] wrap(logic [7:0] pointer, int unsigned place, int unsigned depth);
    return ((pointer + 8'(place)) >= 8'(depth)) ? (pointer + 8'(place) - 8'(depth)) :
        (pointer + 8'(place));
  endfunction

  typedef struct packed {
    logic                    marker;
    logic [MODEL_ADDR_W-7:0] beat_addr;
    logic [$clog2(BURST_MAX_BEATS)-1:0] len;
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

  awq_entry_t awq_entry[WB_AWQ_DEPTH];
  logic [GID_W-1:0] awq_gid[WB_AWQ_DEPTH];
  logic [WB_AWQ_DEPTH-1:0] awq_live;
  bq_entry_t bq_entry[BQ_DEPTH];
  logic [GID_W-1:0] bq_gid[BQ_DEPTH];
  logic [BQ_DEPTH-1:0] bq_live;

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_place
    logic [7:0] slot;
    assign slot = wrap(8'(u_writeback.u_aw_queue.rd_ptr_q), place, WB_AWQ_DEPTH);
    assign awq_entry[place] = u_writeback.u_aw_queue.mem_q[slot];
    assign awq_gid[place] = gid_awq_q[slot];
    assign awq_live[place] = (place < 32'(u_writeback.u_aw_queue.count_q));
  end

  for (genvar place = 0; place < BQ_DEPTH; place++) begin : g_bq_place
    logic [7:0] slot;
    assign slot = wrap(8'(u_writeback.u_b_queue.rd_ptr_q), place, BQ_DEPTH);
    assign bq_entry[place] = u_writeback.u_b_queue.mem_q[slot];
    assign bq_gid[place] = gid_bq_q[slot];
    assign bq_live[place] = (place < 32'(u_writeback.u_b_queue.count_q));
  end

  // a frame has been passed on since reset, and the parity of the next record
  logic started_q;
  logic odd_next_q;

  always_ff @(posedge clk) begin
    if (send_rec) begin
      odd_next_q <= rec_sof ? 1'b1 : !odd_next_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (new_frame) begin
      started_q <= 1'b1;
    end
  end

  // queue pointers, credits and room
  always_comb begin
    if (rst_n) begin
      inv_awq_pointers : assert ((u_writeback.u_aw_queue.count_q <= WB_AWQ_DEPTH) &&
          (u_writeback.u_aw_queue.rd_ptr_q < WB_AWQ_DEPTH) &&
          (8'(u_writeback.u_aw_queue.wr_ptr_q) == wrap(u_writeback.u_aw_queue.rd_ptr_q,
          u_writeback.u_aw_queue.count_q, WB_AWQ_DEPTH)));
      inv_bq_pointers : assert ((u_writeback.u_b_queue.count_q <= BQ_DEPTH) &&
          (u_writeback.u_b_queue.rd_ptr_q < BQ_DEPTH) &&
          (8'(u_writeback.u_b_queue.wr_ptr_q) == wrap(u_writeback.u_b_queue.rd_ptr_q,
          u_writeback.u_b_queue.count_q, BQ_DEPTH)));
      inv_credits : assert ((credits_q <= 8'(WB_CREDITS)) &&
          (credits_q + 8'(wb_credit) == 8'(u_writeback.credits_out_q)));
      inv_entries : assert (32'(u_writeback.awq_count) + 32'(u_writeback.beat_occupied) +
          32'(u_writeback.credits_out_q) <= WB_AWQ_DEPTH);
    end
  end

  // intake against the engine
  always_comb begin
    if (rst_n) begin
      inv_intake_open : assert (u_writeback.frame_open_q == in_frame_q);
      inv_intake_half : assert ((u_writeback.half_valid_q == (in_frame_q &&
          u_writeback.rec_slot_q[0])) && (!in_frame_q || (u_writeback.rec_slot_q[0] == odd_next_q)));
      inv_intake_tag : assert (u_writeback.frame_tag_q == gid_in_q[0]);
      inv_intake_seq : assert (!started_q || (u_writeback.frame_seq_q == seq_of_q[gid_in_q]));
      inv_intake_geometry : assert (!in_frame_q ? ((x_q == '0) && (y_q == '0)) : ((recs_q >= COORD_W'(MIN_RECS)) &&
          (recs_q <= COORD_W'(MAX_RECS)) && (lines_q == lines_of_q[gid_in_q]) &&
          (lines_q >= COORD_W'(1)) && (lines_q <= COORD_W'(MAX_LINES)) && (y_q < lines_q) &&
          (x_q < recs_q) && ((x_q != '0) || (y_q != '0))));
      inv_beat_one : assert (!(u_writeback.beat_valid_q && u_writeback.beat_end_only_q));
      inv_open_frames : assert (open_frames <= GID_W'(OPEN_MAX));
      inv_started : assert (started_q || ((gid_in_q == '0) && !in_frame_q));
    end
  end

  // fence walker
  always_comb begin
    if (rst_n) begin
      inv_walker : assert ((u_writeback.reported_q <= u_writeback.target_q) &&
          (!u_writeback.fence_closed_q || (u_writeback.reported_q == u_writeback.target_q)) &&
          !(u_writeback.close_pending_q && u_writeback.fence_closed_q));
      inv_fence_open : assert (u_writeback.fence_open_q == !u_writeback.fence_closed_q);
      inv_fence_reset : assert (u_writeback.fence_valid_q || (u_writeback.fence_closed_q &&
          (u_writeback.target_q == '0) && !u_writeback.close_pending_q &&
          (u_writeback.fence_seq_q == '0) && (gid_fence_q == '0)));
      inv_fence_frame : assert (!u_writeback.fence_valid_q ||
          ((u_writeback.fence_tag_q == gid_fence_q[0]) &&
          (u_writeback.target_q <= lines_of_q[gid_fence_q]) &&
          (!in_frame_q || (gid_fence_q != gid_in_q) || (u_writeback.target_q <= y_q))));
      inv_closed_count : assert (gid_closed_q == (u_writeback.fence_closed_q ? gid_fence_q :
          gid_fence_q - 1'b1));
      inv_watch_fence : assert (!watch_q || (watch_ahead != '0) ||
          ((u_writeback.target_q <= watch_line_q) && !u_writeback.fence_closed_q &&
          !u_writeback.close_pending_q));
      // the held error belongs to a line that the fence frame has
      inv_pending_err : assert (!u_writeback.pending_err_q || (u_writeback.fence_valid_q &&
          (u_writeback.target_q < lines_of_q[gid_fence_q])));
    end
  end

  // Items of one frame complete lines in order. An item that ends on a line end completes a
  // line more than the item before, and an item that ends inside a line ends inside the frame.
  function automatic logic lines_step(logic [COORD_W-1:0] floor, logic [COORD_W-1:0] lines,
                                      logic tail, logic [COORD_W-1:0] height);
    return (lines >= floor) && (tail || (lines > floor)) && (!tail || (lines < height));
  endfunction

  // every item on its way to the fence, oldest first: the response queue, the burst queue,
  // the burst builder, the beat stage and the half beat
  logic chain_bq;
  logic chain_awq;
  logic chain_build;
  logic chain_beat;
  logic chain_half;
  logic chain_intake;
  logic ahead_ok;
  logic watch_found;
  logic [GID_W-1:0] cur_gid;
  logic cur_end;
  logic [STEP_W-1:0] steps;
  logic ahead;
  logic [COORD_W-1:0] floor;
  logic lines_ok;

  always_comb begin
    chain_bq = 1'b1;
    chain_awq = 1'b1;
    chain_build = 1'b1;
    chain_beat = 1'b1;
    chain_half = 1'b1;
    chain_intake = 1'b1;
    ahead_ok = 1'b1;
    watch_found = 1'b0;
    cur_gid = gid_fence_q;
    cur_end = u_writeback.fence_closed_q || u_writeback.close_pending_q;
    steps = '0;
    ahead = watch_q;
    floor = u_writeback.target_q;
    lines_ok = 1'b1;

    for (int place = 0; place < BQ_DEPTH; place++) begin
      if (bq_live[place]) begin
        chain_bq = chain_bq && (bq_gid[place] == (cur_gid + GID_W'(cur_end))) &&
            (bq_entry[place].tag == bq_gid[place][0]) &&
            (bq_entry[place].seq == seq_of_q[bq_gid[place]]) &&
            (!bq_entry[place].marker || (bq_entry[place].frame_end && !cur_end)) &&
            (bq_entry[place].marker || (bq_entry[place].lines <= lines_of_q[bq_gid[place]])) &&
            (!in_frame_q || (bq_gid[place] != gid_in_q) || (!bq_entry[place].frame_end &&
            (bq_entry[place].lines <= y_q)));
        steps = steps + STEP_W'(cur_end);
        if (cur_end) begin
          floor = '0;
        end
        if (!bq_entry[place].marker) begin
          lines_ok = lines_ok && lines_step(floor, bq_entry[place].lines, bq_entry[place].tail,
              lines_of_q[bq_gid[place]]);
          floor = bq_entry[place].lines;
        end
        if (watch_q && (watch_place_q == PLACE_BQ) && (watch_pos_q == (BQ_PTR_W + 1)'(place))) begin
          watch_found = (bq_gid[place] == watch_gid_q) && !bq_entry[place].marker;
          ahead = 1'b0;
        end else if (ahead && (bq_gid[place] == watch_gid_q)) begin
          ahead_ok = ahead_ok && !bq_entry[place].frame_end &&
              (bq_entry[place].lines <= watch_line_q);
        end
        cur_gid = bq_gid[place];
        cur_end = bq_entry[place].frame_end;
      end
    end

    for (int place = 0; place < WB_AWQ_DEPTH; place++) begin
      if (awq_live[place]) begin
        chain_awq = chain_awq && (awq_gid[place] == (cur_gid + GID_W'(cur_end))) &&
            (awq_entry[place].tag == awq_gid[place][0]) &&
            (awq_entry[place].seq == seq_of_q[awq_gid[place]]) &&
            (!awq_entry[place].marker || (awq_entry[place].frame_end && !cur_end)) &&
            (awq_entry[place].marker || (awq_entry[place].lines <= lines_of_q[awq_gid[place]])) &&
            (!in_frame_q || (awq_gid[place] != gid_in_q) || (!awq_entry[place].frame_end &&
            (awq_entry[place].lines <= y_q)));
        steps = steps + STEP_W'(cur_end);
        if (cur_end) begin
          floor = '0;
        end
        if (!awq_entry[place].marker) begin
          lines_ok = lines_ok && lines_step(floor, awq_entry[place].lines, awq_entry[place].tail,
              lines_of_q[awq_gid[place]]);
          floor = awq_entry[place].lines;
        end
        if (watch_q && (watch_place_q == PLACE_AWQ) && (watch_pos_q == (BQ_PTR_W + 1)'(place)))
            begin
          watch_found = (awq_gid[place] == watch_gid_q) && !awq_entry[place].marker;
          ahead = 1'b0;
        end else if (ahead && (awq_gid[place] == watch_gid_q)) begin
          ahead_ok = ahead_ok && !awq_entry[place].frame_end &&
              (awq_entry[place].lines <= watch_line_q);
        end
        cur_gid = awq_gid[place];
        cur_end = awq_entry[place].frame_end;
      end
    end

    if (u_writeback.build_open_q) begin
      chain_build = chain_build && (gid_build_q == (cur_gid + GID_W'(cur_end))) &&
          (u_writeback.build_lines_q <= lines_of_q[gid_build_q]) &&
          (!in_frame_q || (gid_build_q != gid_in_q) || (u_writeback.build_lines_q <= y_q));
      steps = steps + STEP_W'(cur_end);
      if (cur_end) begin
        floor = '0;
      end
      lines_ok = lines_ok && lines_step(floor, u_writeback.build_lines_q, u_writeback.build_tail_q,
          lines_of_q[gid_build_q]);
      floor = u_writeback.build_lines_q;
      if (watch_q && (watch_place_q == PLACE_BUILD)) begin
        watch_found = (gid_build_q == watch_gid_q);
        ahead = 1'b0;
      end else if (ahead && (gid_build_q == watch_gid_q)) begin
        ahead_ok = ahead_ok && (u_writeback.build_lines_q <= watch_line_q);
      end
      cur_gid = gid_build_q;
      cur_end = 1'b0;
    end

    if (u_writeback.beat_valid_q || u_writeback.beat_end_only_q) begin
      chain_beat = chain_beat && (gid_beat_q == (cur_gid + GID_W'(cur_end))) &&
          (u_writeback.beat_tag_q == gid_beat_q[0]) &&
          (u_writeback.beat_seq_q == seq_of_q[gid_beat_q]) &&
          (!u_writeback.beat_end_only_q || !cur_end) &&
          (!u_writeback.beat_valid_q || (u_writeback.beat_lines_q <= lines_of_q[gid_beat_q])) &&
          (!in_frame_q || (gid_beat_q != gid_in_q) || (u_writeback.beat_valid_q &&
          !u_writeback.beat_end_q && (u_writeback.beat_lines_q <= y_q)));
      steps = steps + STEP_W'(cur_end);
      if (cur_end) begin
        floor = '0;
      end
      if (u_writeback.beat_valid_q) begin
        lines_ok = lines_ok && lines_step(floor, u_writeback.beat_lines_q, u_writeback.beat_tail_q,
            lines_of_q[gid_beat_q]);
        floor = u_writeback.beat_lines_q;
      end
      if (watch_q && (watch_place_q == PLACE_BEAT)) begin
        watch_found = (gid_beat_q == watch_gid_q) && u_writeback.beat_valid_q;
        ahead = 1'b0;
      end else if (ahead && (gid_beat_q == watch_gid_q)) begin
        ahead_ok = ahead_ok && u_writeback.beat_valid_q && !u_writeback.beat_end_q &&
            (u_writeback.beat_lines_q <= watch_line_q);
      end
      cur_gid = gid_beat_q;
      cur_end = u_writeback.beat_end_only_q || u_writeback.beat_end_q;
    end

    if (u_writeback.half_valid_q) begin
      chain_half = chain_half && (gid_in_q == (cur_gid + GID_W'(cur_end))) &&
          (u_writeback.half_lines_q <= y_q);
      steps = steps + STEP_W'(cur_end);
      if (cur_end) begin
        floor = '0;
      end
      lines_ok = lines_ok && lines_step(floor, u_writeback.half_lines_q, !u_writeback.half_eol_q,
          lines_of_q[gid_in_q]);
      floor = u_writeback.half_lines_q;
      if (watch_q && (watch_place_q == PLACE_HALF)) begin
        watch_found = (gid_in_q == watch_gid_q);
        ahead = 1'b0;
      end
      cur_gid = gid_in_q;
      cur_end = 1'b0;
    end

    chain_intake = (cur_end == !in_frame_q) && (gid_in_q == cur_gid);
  end

  always_comb begin
    if (rst_n) begin
      inv_chain_bq : assert (chain_bq);
      inv_chain_awq : assert (chain_awq);
      inv_chain_build : assert (chain_build);
      inv_chain_beat : assert (chain_beat);
      inv_chain_half : assert (chain_half);
      inv_chain_intake : assert (chain_intake);
      inv_chain : assert ((steps == STEP_W'(GID_W'(gid_in_q - gid_fence_q))) &&
          (steps <= STEP_W'(OPEN_MAX)));
      inv_watch_found : assert (!watch_q || watch_found);
      inv_lines_order : assert (lines_ok);
      inv_watch_ahead : assert (!watch_q || ahead_ok);
      inv_watch_line : assert (!watch_q || !in_frame_q || (watch_gid_q != gid_in_q) ||
          (watch_line_q <= y_q));
    end
  end

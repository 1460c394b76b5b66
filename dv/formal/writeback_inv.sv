  // queue slot of a place behind the head, without a division
  function automatic logic [7:0] wrap(logic [7:0] pointer, int unsigned place, int unsigned depth);
    return ((pointer + 8'(place)) >= 8'(depth)) ? (pointer + 8'(place) - 8'(depth)) :
        (pointer + 8'(place));
  endfunction

  localparam int unsigned INV_WOUT_DEPTH = 3;
  localparam int unsigned INV_LEN_W = $clog2(BURST_MAX_BEATS);

  typedef struct packed {
    logic [INV_LEN_W-1:0] len;
    logic                 half;
  } wq_entry_t;

  // beats on their way to W, oldest first: the output queue, then the RAM read
  logic [INV_WOUT_DEPTH:0] beat_live;
  logic [INV_WOUT_DEPTH:0] beat_last;
  logic [INV_WOUT_DEPTH:0] beat_half;

  for (genvar place = 0; place < INV_WOUT_DEPTH; place++) begin : g_wout_place
    logic [7:0] slot;
    assign slot = wrap(8'(u_dut.u_w_out.rd_ptr_q), place, INV_WOUT_DEPTH);
    assign beat_live[place] = (place < 32'(u_dut.u_w_out.count_q));
    assign beat_last[place] = u_dut.u_w_out.mem_q[slot][MODEL_DATA_W+1];
    assign beat_half[place] = u_dut.u_w_out.mem_q[slot][MODEL_DATA_W];
  end

  assign beat_live[INV_WOUT_DEPTH] = u_dut.ram_read_q;
  assign beat_last[INV_WOUT_DEPTH] = u_dut.ram_read_last_q;
  assign beat_half[INV_WOUT_DEPTH] = u_dut.ram_read_half_q;

  // the beats follow the bursts accepted on AW from the one being sent on W, and the write
  // queue holds the bursts after them, its head read up to read_beat_q
  wq_entry_t wq_entry[WB_WRITES_MAX];
  logic [WB_WRITES_MAX-1:0] wq_live;
  logic w_stream_ok;
  logic w_half_ok;
  logic [3:0] stream_burst;
  logic [3:0] stream_beat;

  for (genvar place = 0; place < WB_WRITES_MAX; place++) begin : g_wq_place
    assign wq_entry[place] = u_dut.u_w_queue.mem_q[wrap(8'(u_dut.u_w_queue.rd_ptr_q), place,
        WB_WRITES_MAX)];
    assign wq_live[place] = (place < 32'(u_dut.u_w_queue.count_q));
  end

  always_comb begin
    w_stream_ok = 1'b1;
    w_half_ok = 1'b1;
    stream_burst = w_ptr_q;
    stream_beat = w_beat_q;
    for (int place = 0; place <= INV_WOUT_DEPTH; place++) begin
      if (beat_live[place]) begin
        w_stream_ok = w_stream_ok && (OUT_W'(4'(stream_burst - w_ptr_q)) < w_owed_q) &&
            (beat_last[place] == (stream_beat == burst_len_q[stream_burst]));
        w_half_ok = w_half_ok && (beat_half[place] == (beat_last[place] && burst_half_q[stream_burst]));
        if (stream_beat == burst_len_q[stream_burst]) begin
          stream_burst = stream_burst + 1'b1;
          stream_beat = '0;
        end else begin
          stream_beat = stream_beat + 1'b1;
        end
      end
    end
    w_stream_ok = w_stream_ok && (OUT_W'(u_dut.u_w_queue.count_q) ==
        w_owed_q - OUT_W'(4'(stream_burst - w_ptr_q))) &&
        (4'(u_dut.read_beat_q) == ((u_dut.u_w_queue.count_q == '0) ? 4'd0 : stream_beat)) &&
        ((u_dut.u_w_queue.count_q != '0) || (stream_beat == '0));
    for (int place = 0; place < WB_WRITES_MAX; place++) begin
      if (wq_live[place]) begin
        w_stream_ok = w_stream_ok && (4'(wq_entry[place].len) == burst_len_q[stream_burst + 4'(place)]);
        w_half_ok = w_half_ok && (wq_entry[place].half == burst_half_q[stream_burst + 4'(place)]);
      end
      if ((place == 0) && wq_live[place]) begin
        w_stream_ok = w_stream_ok && (stream_beat <= 4'(wq_entry[place].len));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_writes : assert ((writes_q == OUT_W'(u_dut.writes_q)) && (writes_q <= OUT_W'(WB_WRITES_MAX)) &&
          (w_owed_q <= writes_q) && (b_owed_q <= writes_q) &&
          (w_owed_q + b_owed_q == writes_q) && (4'(aw_ptr_q - b_ptr_q) == 4'(writes_q)) &&
          (4'(aw_ptr_q - w_ptr_q) == 4'(w_owed_q)) && (u_dut.u_w_queue.count_q <= WB_WRITES_MAX) &&
          (u_dut.u_w_queue.rd_ptr_q < WB_WRITES_MAX) &&
          (8'(u_dut.u_w_queue.wr_ptr_q) == wrap(8'(u_dut.u_w_queue.rd_ptr_q),
          u_dut.u_w_queue.count_q, WB_WRITES_MAX)));
      inv_wout : assert ((u_dut.u_w_out.count_q <= INV_WOUT_DEPTH) &&
          (u_dut.u_w_out.rd_ptr_q < INV_WOUT_DEPTH) &&
          (8'(u_dut.u_w_out.wr_ptr_q) == wrap(8'(u_dut.u_w_out.rd_ptr_q), u_dut.u_w_out.count_q,
          INV_WOUT_DEPTH)) && ((u_dut.u_w_out.count_q + u_dut.ram_read_q) <= INV_WOUT_DEPTH));
      inv_w_stream : assert (w_stream_ok);
      inv_fence_open : assert (u_dut.fence_open_q == !u_dut.fence_closed_q);
    end
  end


`ifdef WRITEBACK_AW_INV
  // burst queue entries by their place behind the head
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

  localparam int unsigned INV_BEAT_W = MODEL_ADDR_W - 6;

  awq_entry_t awq_entry[WB_AWQ_DEPTH];
  logic [WB_AWQ_DEPTH-1:0] awq_live;

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_place
    assign awq_entry[place] = u_dut.u_aw_queue.mem_q[wrap(8'(u_dut.u_aw_queue.rd_ptr_q), place,
        WB_AWQ_DEPTH)];
    assign awq_live[place] = (place < 32'(u_dut.u_aw_queue.count_q));
  end

  function automatic logic [REC_CNT_W-1:0] formed_of(logic [ID_W-1:0] id);
    return frame_ended_q[id[1:0]] ? ((frame_recs_q[id[1:0]] + 1'b1) >> 1) :
        (frame_recs_q[id[1:0]] >> 1);
  endfunction

  function automatic logic [REC_CNT_W-1:0] total_of(logic [ID_W-1:0] id);
    return (frame_recs_q[id[1:0]] + 1'b1) >> 1;
  endfunction

  function automatic logic [REC_CNT_W-1:0] issued_of(logic [ID_W-1:0] id);
    if (id == aw_id_q) begin
      return aw_next_q;
    end
    return (ID_W'(intake_id_q - id) > ID_W'(intake_id_q - aw_id_q)) ? total_of(id) : '0;
  endfunction

  function automatic logic [INV_BEAT_W-1:0] base_of(logic [ID_W-1:0] id);
    return frame_base_q[id[1:0]][MODEL_ADDR_W-1:6];
  endfunction

  // frame of every item, counted back from the intake by the frame ends after it
  logic [ID_W-1:0] next_id;
  logic stage_end;
  logic [ID_W-1:0] stage_id;
  logic [ID_W-1:0] awq_id[WB_AWQ_DEPTH];
  logic [REC_CNT_W-1:0] awq_before[WB_AWQ_DEPTH];
  logic [REC_CNT_W-1:0] build_before;
  logic [REC_CNT_W-1:0] build_count;

  assign next_id = in_frame_q ? intake_id_q - 1'b1 : intake_id_q;
  assign stage_end = (u_dut.beat_valid_q && u_dut.beat_end_q) || u_dut.beat_end_only_q;
  assign stage_id = next_id - ID_W'(stage_end);
  assign build_count = u_dut.build_open_q ? REC_CNT_W'(u_dut.build_len_q) + 1'b1 : '0;

  always_comb begin
    logic [ID_W-1:0] ends;
    ends = ID_W'(stage_end);
    for (int place = WB_AWQ_DEPTH - 1; place >= 0; place--) begin
      if (awq_live[place]) begin
        ends = ends + ID_W'(awq_entry[place].frame_end);
      end
      awq_id[place] = next_id - ends;
    end
    awq_before[0] = '0;
    for (int place = 1; place < WB_AWQ_DEPTH; place++) begin
      awq_before[place] = awq_entry[place-1].frame_end ? '0 : awq_before[place-1] +
          (awq_entry[place-1].marker ? '0 : REC_CNT_W'(awq_entry[place-1].len) + 1'b1);
    end
    build_before = '0;
    for (int place = 0; place < WB_AWQ_DEPTH; place++) begin
      if (awq_live[place]) begin
        build_before = awq_entry[place].frame_end ? '0 : awq_before[place] +
            (awq_entry[place].marker ? '0 : REC_CNT_W'(awq_entry[place].len) + 1'b1);
      end
    end
  end

  // the first burst that carries beats belongs to the frame being written
  logic awq_head_ok;

  always_comb begin
    logic found;
    found = 1'b0;
    awq_head_ok = 1'b1;
    for (int place = 0; place < WB_AWQ_DEPTH; place++) begin
      if (awq_live[place] && !awq_entry[place].marker && !found) begin
        found = 1'b1;
        awq_head_ok = (awq_id[place] == aw_id_q);
      end
    end
    if (!found && (u_dut.build_open_q || u_dut.beat_valid_q)) begin
      found = 1'b1;
      awq_head_ok = (stage_id == aw_id_q);
    end
    if (!found) begin
      awq_head_ok = (aw_id_q == intake_id_q) || (aw_next_q == formed_of(aw_id_q));
    end
  end

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_chain
    always_comb begin
      if (rst_n && awq_live[place]) begin
        inv_awq_marker : assert (!awq_entry[place].marker || (awq_entry[place].frame_end &&
            !frame_recs_q[awq_id[place][1:0]][0]));
        inv_awq_frame : assert ((ID_W'(intake_id_q - awq_id[place]) >= 1) &&
            (ID_W'(intake_id_q - awq_id[place]) <= (awq_entry[place].marker ? ID_W'(intake_id_q - fence_id_q) :
            ID_W'(intake_id_q - aw_id_q))));
        inv_awq_addr : assert (awq_entry[place].marker || (awq_entry[place].beat_addr ==
            base_of(awq_id[place]) + INV_BEAT_W'(issued_of(awq_id[place]) + awq_before[place])));
        inv_awq_marker_order : assert (!awq_entry[place].marker || (((writes_q == '0) ||
            (ID_W'(intake_id_q - burst_id_q[4'(b_ptr_q + 4'(writes_q) - 1'b1)]) >=
            ID_W'(intake_id_q - awq_id[place]))) && ((ID_W'(intake_id_q - awq_id[place]) <=
            ID_W'(intake_id_q - aw_id_q)) || (aw_next_q == '0))));
        inv_awq_page : assert (awq_entry[place].marker ||
            ((7'(awq_entry[place].beat_addr[5:0]) + 7'(awq_entry[place].len) <= 7'd63) &&
            (awq_entry[place].frame_end || (awq_entry[place].len == INV_LEN_W'(BURST_MAX_BEATS - 1)) ||
            (7'(awq_entry[place].beat_addr[5:0]) + 7'(awq_entry[place].len) == 7'd63))));
        inv_awq_fit : assert (awq_entry[place].marker || (issued_of(awq_id[place]) + awq_before[place] +
            REC_CNT_W'(awq_entry[place].len) + 1'b1 <= formed_of(awq_id[place])));
        inv_awq_end : assert (!awq_entry[place].frame_end || (frame_ended_q[awq_id[place][1:0]] &&
            (issued_of(awq_id[place]) + awq_before[place] + (awq_entry[place].marker ? '0 :
            REC_CNT_W'(awq_entry[place].len) + 1'b1) == total_of(awq_id[place]))));
        inv_awq_half : assert (awq_entry[place].marker || (awq_entry[place].half ==
            (awq_entry[place].frame_end && frame_recs_q[awq_id[place][1:0]][0])));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_awq_pointers : assert ((u_dut.u_aw_queue.count_q <= WB_AWQ_DEPTH) &&
          (u_dut.u_aw_queue.rd_ptr_q < WB_AWQ_DEPTH) &&
          (8'(u_dut.u_aw_queue.wr_ptr_q) == wrap(8'(u_dut.u_aw_queue.rd_ptr_q),
          u_dut.u_aw_queue.count_q, WB_AWQ_DEPTH)));
      inv_intake : assert ((u_dut.frame_open_q == in_frame_q) &&
          (!in_frame_q || (frames_started_q && !frame_ended_q[next_id[1:0]] &&
          (u_dut.half_valid_q == frame_recs_q[next_id[1:0]][0]) &&
          (u_dut.rec_slot_q == {base_of(next_id), 1'b0} + (INV_BEAT_W + 1)'(frame_recs_q[next_id[1:0]])) &&
          (frame_recs_q[next_id[1:0]] == REC_CNT_W'(y_q) * REC_CNT_W'(pairs_q) + REC_CNT_W'(x_q)) &&
          (x_q < pairs_q) && (y_q < lines_q))) &&
          (in_frame_q || (!u_dut.half_valid_q && (x_q == '0) && (y_q == '0) &&
          (!frames_started_q || frame_ended_q[intake_slot]))));
      inv_frames : assert ((frames_started_q || ((intake_id_q == '0) && (aw_id_q == '0) &&
          (aw_next_q == '0) && !fence_valid_q && (fence_id_q == '0) && (writes_q == '0))) && (ID_W'(intake_id_q - aw_id_q) <= ID_W'(RING - 1)) &&
          ((intake_id_q == aw_id_q) ? ((aw_next_q == '0) && !in_frame_q) :
          (aw_next_q <= formed_of(aw_id_q))));
      inv_stage_one : assert (!(u_dut.beat_valid_q && u_dut.beat_end_only_q));
      inv_stage_idle : assert (!stage_end || !u_dut.half_valid_q);
      inv_build : assert (!u_dut.build_open_q || ((u_dut.build_addr_q == base_of(stage_id) +
          INV_BEAT_W'(issued_of(stage_id) + build_before)) &&
          (u_dut.build_len_q < INV_LEN_W'(BURST_MAX_BEATS - 1)) &&
          (7'(u_dut.build_addr_q[5:0]) + 7'(u_dut.build_len_q) < 7'd63)));
      inv_beat : assert (!u_dut.beat_valid_q || ((u_dut.beat_addr_q == base_of(stage_id) +
          INV_BEAT_W'(issued_of(stage_id) + build_before + build_count)) &&
          (u_dut.beat_half_q == (u_dut.beat_end_q && frame_recs_q[stage_id[1:0]][0]))));
      inv_beat_sum : assert (!(in_frame_q || stage_end || u_dut.build_open_q) ||
          (issued_of(stage_id) + build_before + build_count + REC_CNT_W'(u_dut.beat_valid_q) ==
          formed_of(stage_id)));
      inv_awq_head : assert (awq_head_ok);
      inv_w_half : assert (w_half_ok);
      inv_credits : assert ((credits_q <= 8'(WB_CREDITS)) &&
          (credits_q + 8'(wb_credit) == 8'(u_dut.credits_out_q)) &&
          (32'(u_dut.awq_count) + 32'(u_dut.beat_occupied) + 32'(u_dut.credits_out_q) <= WB_AWQ_DEPTH));
      inv_between : assert (in_frame_q || stage_end || (!u_dut.build_open_q && !u_dut.beat_valid_q));
      inv_unstarted : assert (frames_started_q || ((u_dut.u_aw_queue.count_q == '0) &&
          !u_dut.build_open_q && !u_dut.beat_valid_q && !u_dut.beat_end_only_q));
      inv_stage_ended : assert (!stage_end || frame_ended_q[stage_id[1:0]]);
    end
  end

  // frames from the fence frame to the intake
  for (genvar age = 1; age < RING; age++) begin : g_frame
    logic [ID_W-1:0] id;

    assign id = intake_id_q - ID_W'(age);

    always_comb begin
      if (rst_n && frames_started_q && (ID_W'(age) <= ID_W'(intake_id_q - fence_id_q))) begin
        inv_frame : assert ((frame_base_q[id[1:0]][5:0] == '0) &&
            (frame_base_q[id[1:0]][MODEL_ADDR_W-1:BASE_W] == '0) &&
            (frame_recs_q[id[1:0]] >= 1) &&
            (frame_recs_q[id[1:0]] <= REC_CNT_W'(pairs_q) * REC_CNT_W'(lines_q)) &&
            ((age == 1) || frame_ended_q[id[1:0]]) &&
            (frame_ended_q[id[1:0]] || (frame_recs_q[id[1:0]] < REC_CNT_W'(pairs_q) * REC_CNT_W'(lines_q))));
      end
    end
  end

  // bursts that wait for B lie between the fence frame and the frame being written, in order
  logic bursts_ok;

  always_comb begin
    logic [ID_W-1:0] age_last;
    logic [ID_W-1:0] age;
    bursts_ok = (fence_valid_q || (fence_id_q == '0)) &&
        (ID_W'(intake_id_q - aw_id_q) <= ID_W'(intake_id_q - fence_id_q)) &&
        (ID_W'(intake_id_q - fence_id_q) <= ID_W'(RING - 1));
    age_last = ID_W'(intake_id_q - fence_id_q);
    for (int place = 0; place < WB_WRITES_MAX; place++) begin
      if (OUT_W'(place) < writes_q) begin
        age = ID_W'(intake_id_q - burst_id_q[4'(b_ptr_q + 4'(place))]);
        bursts_ok = bursts_ok && (age <= age_last) && (age >= ID_W'(intake_id_q - aw_id_q)) &&
            ((age != ID_W'(intake_id_q - aw_id_q)) || (aw_next_q != '0));
        age_last = age;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_bursts : assert (bursts_ok);
    end
  end
`endif

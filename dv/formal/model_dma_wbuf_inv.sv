  localparam int unsigned INV_WQ_DEPTH = WB_WRITES_MAX;
  localparam int unsigned INV_WOUT_DEPTH = 3;

  typedef struct packed {
    logic [INV_LEN_W-1:0] len;
    logic                 half;
  } wq_entry_t;

  typedef struct packed {
    logic                    last;
    logic                    half;
    logic [MODEL_DATA_W-1:0] data;
  } wout_entry_t;

  // w queue and w output entries by their place behind the head
  wq_entry_t wq_entry[INV_WQ_DEPTH];
  logic [INV_WQ_DEPTH-1:0] wq_live;
  wout_entry_t wout_entry[INV_WOUT_DEPTH];
  logic [INV_WOUT_DEPTH-1:0] wout_live;

  for (genvar place = 0; place < INV_WQ_DEPTH; place++) begin : g_wq_place
    assign wq_entry[place] = u_writeback.u_w_queue.mem_q[wrap(u_writeback.u_w_queue.rd_ptr_q,
        place, INV_WQ_DEPTH)];
    assign wq_live[place] = (place < 32'(u_writeback.u_w_queue.count_q));
  end

  for (genvar place = 0; place < INV_WOUT_DEPTH; place++) begin : g_wout_place
    assign wout_entry[place] = u_writeback.u_w_out.mem_q[wrap(u_writeback.u_w_out.rd_ptr_q,
        place, INV_WOUT_DEPTH)];
    assign wout_live[place] = (place < 32'(u_writeback.u_w_out.count_q));
  end

  // beats issued on AW and not yet sent on W, and bursts whose last beat is still inside
  logic [SUM_W-1:0] w_pending;
  logic [WOUT_W-1:0] w_lasts;
  logic [SUM_W-1:0] w_gap;
  logic [ID_W-1:0] wout_age;

  assign wout_age = age_of(wout_id_q);

  always_comb begin
    w_pending = SUM_W'(u_writeback.ram_read_q) - SUM_W'(u_writeback.read_beat_q);
    w_lasts = WOUT_W'(u_writeback.ram_read_q && u_writeback.ram_read_last_q);
    for (int place = 0; place < INV_WQ_DEPTH; place++) begin
      w_pending = w_pending + (wq_live[place] ? SUM_W'(wq_entry[place].len) + 1'b1 : '0);
    end
    for (int place = 0; place < INV_WOUT_DEPTH; place++) begin
      w_pending = w_pending + SUM_W'(wout_live[place]);
      w_lasts = w_lasts + WOUT_W'(wout_live[place] && wout_entry[place].last);
    end
  end

  // the same beats counted from the harness's W and AW pointers
  always_comb begin
    w_gap = '0;
    for (int age = 0; age <= FRAMES; age++) begin
      if (ID_W'(age) >= wout_age) begin
        w_gap = w_gap + SUM_W'(issued(close_id_q + ID_W'(age)));
      end
    end
    w_gap = w_gap - SUM_W'(wout_next_q);
  end

  // frame of every queued response
  logic [ID_W-1:0] bq_id[INV_BQ_DEPTH];
  logic [WOUT_W:0] bq_bursts;

  always_comb begin
    bq_id[0] = close_id_q + ID_W'(u_writeback.close_pending_q);
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      if (place > 0) begin
        bq_id[place] = bq_id[place-1] + ID_W'(bq_entry[place-1].frame_end);
      end
    end
    bq_bursts = '0;
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      bq_bursts = bq_bursts + (WOUT_W + 1)'(bq_live[place] && !bq_entry[place].marker);
    end
  end

  // beats still to leave on W up to the end of a burst, by its count of bursts ahead in the
  // response queue, from the stage (w output fifo, then the ram read) and the w queue
  logic [SUM_W-1:0] stage_upto[INV_WOUT_DEPTH+1];
  logic [SUM_W-1:0] stage_all;
  logic [SUM_W-1:0] wq_upto[INV_WQ_DEPTH];

  always_comb begin
    logic [WOUT_W-1:0] lasts;
    stage_all = '0;
    lasts = '0;
    for (int place = 0; place <= INV_WOUT_DEPTH; place++) begin
      stage_upto[place] = '0;
    end
    for (int place = 0; place <= INV_WOUT_DEPTH; place++) begin
      logic live;
      logic last;
      live = (place < INV_WOUT_DEPTH) ? wout_live[place] : u_writeback.ram_read_q;
      last = (place < INV_WOUT_DEPTH) ? wout_entry[place].last : u_writeback.ram_read_last_q;
      if (live) begin
        stage_all = stage_all + 1'b1;
        if (last) begin
          for (int slot_index = 0; slot_index <= INV_WOUT_DEPTH; slot_index++) begin
            if (lasts == WOUT_W'(slot_index)) begin
              stage_upto[slot_index] = stage_all;
            end
          end
          lasts = lasts + 1'b1;
        end
      end
    end
    for (int place = 0; place < INV_WQ_DEPTH; place++) begin
      wq_upto[place] = ((place == 0) ? stage_all - SUM_W'(u_writeback.read_beat_q) :
          wq_upto[place-1]) + SUM_W'(wq_entry[place].len) + 1'b1;
    end
  end

  function automatic logic [SUM_W-1:0] beats_upto(logic [WOUT_W:0] burst);
    logic [WOUT_W:0] beyond;
    beyond = burst - (WOUT_W + 1)'(mem_b_owed_q);
    if (burst < (WOUT_W + 1)'(mem_b_owed_q)) begin
      return '0;
    end else if (beyond < (WOUT_W + 1)'(w_lasts)) begin
      return stage_upto[beyond[1:0]];
    end else begin
      return wq_upto[beyond - (WOUT_W + 1)'(w_lasts)];
    end
  endfunction

  // beats from the W pointer to the end of a frame
  function automatic logic [SUM_W-1:0] beats_to_end(logic [ID_W-1:0] id);
    logic [SUM_W-1:0] sum;
    sum = '0;
    for (int age = 0; age <= FRAMES; age++) begin
      if ((ID_W'(age) >= age_of(wout_id_q)) && (ID_W'(age) <= age_of(id))) begin
        sum = sum + SUM_W'(total_beats(close_id_q + ID_W'(age)));
      end
    end
    return (age_of(wout_id_q) <= age_of(id)) ? sum - SUM_W'(wout_next_q) : '0;
  endfunction

  logic [WOUT_W:0] bq_ahead[INV_BQ_DEPTH];
  logic [SUM_W-1:0] bq_upto[INV_BQ_DEPTH];

  always_comb begin
    bq_ahead[0] = '0;
    for (int place = 1; place < INV_BQ_DEPTH; place++) begin
      bq_ahead[place] = bq_ahead[place-1] + (WOUT_W + 1)'(!bq_entry[place-1].marker);
    end
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      if (!bq_entry[place].marker) begin
        bq_upto[place] = beats_upto(bq_ahead[place]);
      end else if (bq_ahead[place] == '0) begin
        bq_upto[place] = '0;
      end else begin
        bq_upto[place] = beats_upto(bq_ahead[place] - 1'b1);
      end
    end
  end

  for (genvar place = 0; place < INV_BQ_DEPTH; place++) begin : g_bq_beats
    always_comb begin
      if (rst_n && bq_live[place]) begin
        inv_bq_marker : assert (!bq_entry[place].marker || bq_entry[place].frame_end);
        inv_bq_beats : assert (bq_entry[place].frame_end ?
            (bq_upto[place] == beats_to_end(bq_id[place])) :
            (bq_upto[place] <= beats_to_end(bq_id[place])));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_bq_bursts : assert (bq_bursts == (WOUT_W + 1)'(writes_q));
      inv_stage_tail : assert (stage_all - ((w_lasts == '0) ? '0 :
          stage_upto[2'(w_lasts - 1'b1)]) <= SUM_W'(u_writeback.read_beat_q));
      inv_close_written : assert (!u_writeback.close_pending_q ||
          (beats_to_end(close_id_q) == '0));
      inv_wq_pointers : assert ((u_writeback.u_w_queue.count_q <= INV_WQ_DEPTH) &&
          (u_writeback.u_w_queue.rd_ptr_q < INV_WQ_DEPTH) &&
          (8'(u_writeback.u_w_queue.wr_ptr_q) == wrap(u_writeback.u_w_queue.rd_ptr_q,
          u_writeback.u_w_queue.count_q, INV_WQ_DEPTH)));
      inv_wout_pointers : assert ((u_writeback.u_w_out.count_q <= INV_WOUT_DEPTH) &&
          (u_writeback.u_w_out.rd_ptr_q < INV_WOUT_DEPTH) &&
          (8'(u_writeback.u_w_out.wr_ptr_q) == wrap(u_writeback.u_w_out.rd_ptr_q,
          u_writeback.u_w_out.count_q, INV_WOUT_DEPTH)));
      inv_wout_room : assert (32'(u_writeback.u_w_out.count_q) + 32'(u_writeback.ram_read_q) <=
          INV_WOUT_DEPTH);
      inv_read_beat : assert (wq_live[0] ? (u_writeback.read_beat_q <= wq_entry[0].len) :
          (u_writeback.read_beat_q == '0));
      inv_writes_split : assert ((32'(u_writeback.writes_q) <= WB_WRITES_MAX) &&
          (WOUT_W'(u_writeback.writes_q) == writes_q) &&
          (32'(writes_q) == 32'(u_writeback.u_w_queue.count_q) + 32'(w_lasts) +
          32'(mem_b_owed_q)));
      inv_wout_window : assert (wout_age <= age_of(write_id_q));
      inv_wout_next : assert (wout_next_q <= issued(wout_id_q));
      inv_w_gap : assert (w_gap == w_pending);
    end
  end

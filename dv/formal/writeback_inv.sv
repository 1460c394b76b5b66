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

  for (genvar place = 0; place < INV_WOUT_DEPTH; place++) begin : g_wout_place
    logic [7:0] slot;
    assign slot = wrap(8'(u_dut.u_w_out.rd_ptr_q), place, INV_WOUT_DEPTH);
    assign beat_live[place] = (place < 32'(u_dut.u_w_out.count_q));
    assign beat_last[place] = u_dut.u_w_out.mem_q[slot][MODEL_DATA_W+1];
  end

  assign beat_live[INV_WOUT_DEPTH] = u_dut.ram_read_q;
  assign beat_last[INV_WOUT_DEPTH] = u_dut.ram_read_last_q;

  // the beats follow the bursts accepted on AW from the one being sent on W, and the write
  // queue holds the bursts after them, its head read up to read_beat_q
  wq_entry_t wq_entry[WB_WRITES_MAX];
  logic [WB_WRITES_MAX-1:0] wq_live;
  logic w_stream_ok;
  logic [3:0] stream_burst;
  logic [3:0] stream_beat;

  for (genvar place = 0; place < WB_WRITES_MAX; place++) begin : g_wq_place
    assign wq_entry[place] = u_dut.u_w_queue.mem_q[wrap(8'(u_dut.u_w_queue.rd_ptr_q), place,
        WB_WRITES_MAX)];
    assign wq_live[place] = (place < 32'(u_dut.u_w_queue.count_q));
  end

  always_comb begin
    w_stream_ok = 1'b1;
    stream_burst = w_ptr_q;
    stream_beat = w_beat_q;
    for (int place = 0; place <= INV_WOUT_DEPTH; place++) begin
      if (beat_live[place]) begin
        w_stream_ok = w_stream_ok && (OUT_W'(4'(stream_burst - w_ptr_q)) < w_owed_q) &&
            (beat_last[place] == (stream_beat == burst_len_q[stream_burst]));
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

module model_dma_fence_fv
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 2,
    parameter int unsigned FETCH_BURST_BEATS = BURST_MAX_BEATS,
    parameter int unsigned MAX_WIDTH = 66,
    parameter int unsigned FRAME_MIN_WIDTH = MIN_WIDTH,
    parameter int unsigned FRAME_MAX_WIDTH = MAX_WIDTH,
    parameter int unsigned MAX_LINES = 2,
    parameter int unsigned BASE_W = 13,
    parameter int unsigned WB_CREDITS = 64,
    parameter int unsigned WB_BUF_WORDS = 64,
    parameter int unsigned WB_WRITES_MAX = 16,
    parameter int unsigned WB_AWQ_DEPTH = 64
) (
    input logic                    clk,
    input logic                    reset,
    input logic [MODEL_ADDR_W-1:0] watch_choice,
    input logic                    start,
    input logic                    start_bypass,
    input logic [ FRAME_SEQ_W-1:0] run_length,
    input logic [MODEL_ADDR_W-1:0] start_base,
    input logic [     COORD_W-1:0] start_width,
    input logic [     COORD_W-1:0] start_height,
    input logic                    cut,
    input logic [             7:0] cut_recs,
    input logic                    cut_half,
    input logic                    eng_take,
    input logic                    eng_cut,
    input logic                    eng_send,
    input logic                    arready,
    input logic                    rvalid,
    input logic [             1:0] rresp,
    input logic                    awready,
    input logic                    wready,
    input logic                    bvalid,
    input logic [             1:0] bresp
);

  model_dma_read_fv #(
      .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
      .FETCH_BURST_BEATS(FETCH_BURST_BEATS),
      .MAX_WIDTH        (MAX_WIDTH),
      .FRAME_MIN_WIDTH  (FRAME_MIN_WIDTH),
      .FRAME_MAX_WIDTH  (FRAME_MAX_WIDTH),
      .MAX_LINES        (MAX_LINES),
      .BASE_W           (BASE_W),
      .WB_CREDITS       (WB_CREDITS),
      .WB_BUF_WORDS     (WB_BUF_WORDS),
      .WB_WRITES_MAX    (WB_WRITES_MAX),
      .WB_AWQ_DEPTH     (WB_AWQ_DEPTH)
  ) u_read (
      .*
  );

  // widths of the harness, for the small configuration of the proof file
  localparam int unsigned CNT_W = 8;
  localparam int unsigned ID_W = 3;
  localparam int unsigned RING = 4;
  localparam int unsigned FRAMES = 4;

  function automatic logic [1:0] slot(logic [ID_W-1:0] id);
    return id[1:0];
  endfunction

  function automatic logic [CNT_W-1:0] sent_total(logic [ID_W-1:0] id);
    return u_read.u_dma.frame_cut_q[slot(id)] ?
        (u_read.u_dma.frame_final_q[slot(id)] - CNT_W'(u_read.u_dma.frame_half_q[slot(id)])) :
        u_read.u_dma.frame_total_q[slot(id)];
  endfunction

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
    assign awq_entry[place] = u_read.u_dma.u_writeback.u_aw_queue.mem_q[wrap(u_read.u_dma.u_writeback.u_aw_queue.rd_ptr_q,
        place, WB_AWQ_DEPTH)];
    assign awq_live[place] = (place < 32'(u_read.u_dma.u_writeback.u_aw_queue.count_q));
  end

  for (genvar place = 0; place < INV_BQ_DEPTH; place++) begin : g_bq_place
    assign bq_entry[place] = u_read.u_dma.u_writeback.u_b_queue.mem_q[wrap(u_read.u_dma.u_writeback.u_b_queue.rd_ptr_q,
        place, INV_BQ_DEPTH)];
    assign bq_live[place] = (place < 32'(u_read.u_dma.u_writeback.u_b_queue.count_q));
  end

  // frame ends passed on and not yet closed
  logic [ID_W:0] ends_pending;

  always_comb begin
    ends_pending = (ID_W + 1)'(u_read.u_dma.u_writeback.beat_valid_q && u_read.u_dma.u_writeback.beat_end_q) +
        (ID_W + 1)'(u_read.u_dma.u_writeback.beat_end_only_q) + (ID_W + 1)'(u_read.u_dma.u_writeback.close_pending_q);
    for (int place = 0; place < WB_AWQ_DEPTH; place++) begin
      ends_pending = ends_pending + (ID_W + 1)'(awq_live[place] && awq_entry[place].frame_end);
    end
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      ends_pending = ends_pending + (ID_W + 1)'(bq_live[place] && bq_entry[place].frame_end);
    end
  end

  // queue pointers
  always_comb begin
    if (u_read.u_dma.rst_n) begin
      inv_awq_pointers : assert ((u_read.u_dma.u_writeback.u_aw_queue.count_q <= WB_AWQ_DEPTH) &&
          (u_read.u_dma.u_writeback.u_aw_queue.rd_ptr_q < WB_AWQ_DEPTH) &&
          (8'(u_read.u_dma.u_writeback.u_aw_queue.wr_ptr_q) == wrap(u_read.u_dma.u_writeback.u_aw_queue.rd_ptr_q,
          u_read.u_dma.u_writeback.u_aw_queue.count_q, WB_AWQ_DEPTH)));
      inv_bq_pointers : assert ((u_read.u_dma.u_writeback.u_b_queue.count_q <= INV_BQ_DEPTH) &&
          (u_read.u_dma.u_writeback.u_b_queue.rd_ptr_q < INV_BQ_DEPTH) &&
          (8'(u_read.u_dma.u_writeback.u_b_queue.wr_ptr_q) == wrap(u_read.u_dma.u_writeback.u_b_queue.rd_ptr_q,
          u_read.u_dma.u_writeback.u_b_queue.count_q, INV_BQ_DEPTH)));
    end
  end

  // credits and burst queue room
  always_comb begin
    if (u_read.u_dma.rst_n) begin
      inv_credits : assert ((u_read.u_dma.credits_q <= 8'(WB_CREDITS)) &&
          (u_read.u_dma.credits_q + 8'(u_read.u_dma.wb_credit) == 8'(u_read.u_dma.u_writeback.credits_out_q)));
      inv_entries : assert (32'(u_read.u_dma.u_writeback.awq_count) + 32'(u_read.u_dma.u_writeback.beat_occupied) +
          32'(u_read.u_dma.u_writeback.credits_out_q) <= WB_AWQ_DEPTH);
    end
  end

  // frame pointers of the environment
  always_comb begin
    if (u_read.u_dma.rst_n) begin
      inv_close_behind_start : assert (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q) <= ID_W'(FRAMES));
      inv_send_behind_start : assert (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.send_id_q) <= ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q));
      inv_take_behind_send : assert (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.take_id_q) <= ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.send_id_q));
      inv_ends_pending : assert ((ID_W + 1)'(ID_W'(u_read.u_dma.send_id_q - u_read.u_dma.close_id_q)) == ends_pending);
      inv_take_count : assert ((u_read.u_dma.take_id_q == u_read.u_dma.start_id_q) ? (u_read.u_dma.take_count_q == '0) :
          (u_read.u_dma.frame_cut_q[slot(u_read.u_dma.take_id_q)] ? (u_read.u_dma.take_count_q <= u_read.u_dma.frame_final_q[slot(u_read.u_dma.take_id_q)] + 1'b1) :
          (u_read.u_dma.take_count_q < u_read.u_dma.frame_total_q[slot(u_read.u_dma.take_id_q)])));
      inv_open_frame : assert (!u_read.u_dma.fc_open_q || !u_read.u_dma.frame_cut_q[slot(u_read.u_dma.last_id)]);
      inv_send_count : assert ((u_read.u_dma.send_id_q != u_read.u_dma.take_id_q) || (u_read.u_dma.send_count_q <= u_read.u_dma.take_count_q));
      inv_send_limit : assert ((u_read.u_dma.send_id_q == u_read.u_dma.start_id_q) ? (u_read.u_dma.send_count_q == '0) :
          (u_read.u_dma.frame_cut_q[slot(u_read.u_dma.send_id_q)] ? (u_read.u_dma.send_count_q <= sent_total(u_read.u_dma.send_id_q) + 1'b1) :
          (u_read.u_dma.send_count_q < u_read.u_dma.frame_total_q[slot(u_read.u_dma.send_id_q)])));
    end
  end

  // frames started and not yet closed hold a geometry that a start allows
  logic [COORD_W-1:0] frame_lines_q[RING];

  always_ff @(posedge clk) begin
    if (u_read.u_dma.start_model) begin
      frame_lines_q[slot(u_read.u_dma.start_id_q)] <= start_height;
    end
  end

  for (genvar age = 0; age < FRAMES; age++) begin : g_open_frame
    logic [ID_W-1:0] id;
    logic open;
    logic [CNT_W-1:0] total;

    assign id = u_read.u_dma.close_id_q + ID_W'(age);
    assign open = (age < 32'(ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q)));

    always_comb begin
      total = '0;
      for (int line = 0; line < MAX_LINES; line++) begin
        if (COORD_W'(line) < frame_lines_q[slot(id)]) begin
          total = total + CNT_W'(u_read.u_dma.frame_pairs_q[slot(id)]);
        end
      end
    end

    always_comb begin
      if (u_read.u_dma.rst_n && open) begin
        inv_frame_geometry : assert ((u_read.u_dma.frame_base_q[slot(id)][5:0] == '0) &&
            (u_read.u_dma.frame_base_q[slot(id)][MODEL_ADDR_W-1:BASE_W] == '0) &&
            (32'(u_read.u_dma.frame_pairs_q[slot(id)]) >= FRAME_MIN_WIDTH / 2) &&
            (32'(u_read.u_dma.frame_pairs_q[slot(id)]) <= FRAME_MAX_WIDTH / 2) &&
            (frame_lines_q[slot(id)] >= 1) && (frame_lines_q[slot(id)] <= COORD_W'(MAX_LINES)) &&
            (u_read.u_dma.frame_total_q[slot(id)] == total));
        inv_frame_cut : assert (!u_read.u_dma.frame_cut_q[slot(id)] || ((u_read.u_dma.frame_final_q[slot(id)] != '0) &&
            (u_read.u_dma.frame_final_q[slot(id)] <= u_read.u_dma.frame_total_q[slot(id)]) &&
            ((u_read.u_dma.frame_final_q[slot(id)] != u_read.u_dma.frame_total_q[slot(id)]) || u_read.u_dma.frame_half_q[slot(id)])));
      end
    end
  end

  // write chain: beats issued on AW, queued as bursts, held by the builder and the beat stage
  localparam int unsigned BEAT_W = MODEL_ADDR_W - 6;

  function automatic logic [CNT_W-1:0] total_beats(logic [ID_W-1:0] id);
    return CNT_W'((sent_total(id) + 1'b1) >> 1);
  endfunction

  function automatic logic [ID_W-1:0] age_of(logic [ID_W-1:0] id);
    return ID_W'(id - u_read.u_dma.close_id_q);
  endfunction

  // beats a frame has formed so far
  function automatic logic [CNT_W-1:0] formed(logic [ID_W-1:0] id);
    return (id != u_read.u_dma.send_id_q) ? total_beats(id) : CNT_W'(u_read.u_dma.send_count_q >> 1);
  endfunction

  // beats a frame has issued on AW, as the write pointer counts them
  function automatic logic [CNT_W-1:0] issued(logic [ID_W-1:0] id);
    return (age_of(id) < age_of(u_read.u_dma.write_id_q)) ? total_beats(id) :
        ((id == u_read.u_dma.write_id_q) ? u_read.u_dma.write_next_q : '0);
  endfunction

  function automatic logic [BEAT_W-1:0] base_beat(logic [ID_W-1:0] id);
    return u_read.u_dma.frame_base_q[slot(id)][MODEL_ADDR_W-1:6];
  endfunction

  logic stage_end;
  logic [ID_W-1:0] resp_ends;
  logic [ID_W-1:0] awq_id[WB_AWQ_DEPTH];
  logic [CNT_W-1:0] awq_before[WB_AWQ_DEPTH];
  logic [ID_W-1:0] build_id;
  logic [CNT_W-1:0] build_before;
  logic [CNT_W-1:0] build_beats;
  logic [ID_W-1:0] head_id;

  assign stage_end = (u_read.u_dma.u_writeback.beat_valid_q && u_read.u_dma.u_writeback.beat_end_q) ||
      u_read.u_dma.u_writeback.beat_end_only_q;
  assign build_beats = u_read.u_dma.u_writeback.build_open_q ? CNT_W'(u_read.u_dma.u_writeback.build_len_q) + 1'b1 : '0;

  always_comb begin
    resp_ends = ID_W'(u_read.u_dma.u_writeback.close_pending_q);
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      resp_ends = resp_ends + ID_W'(bq_live[place] && bq_entry[place].frame_end);
    end
  end

  // frame and beat offset of every queued burst, from the frame ends ahead of it
  always_comb begin
    awq_id[0] = u_read.u_dma.close_id_q + resp_ends;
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
      if (u_read.u_dma.rst_n && awq_live[place]) begin
        inv_awq_marker : assert (!awq_entry[place].marker || awq_entry[place].frame_end);
        inv_awq_addr : assert (awq_entry[place].marker || (awq_entry[place].beat_addr ==
            base_beat(awq_id[place]) + BEAT_W'(issued(awq_id[place]) + awq_before[place])));
        inv_awq_fit : assert (awq_entry[place].marker || (SUM_W'(issued(awq_id[place])) +
            SUM_W'(awq_before[place]) + SUM_W'(awq_entry[place].len) + 1'b1 <=
            SUM_W'(formed(awq_id[place]))));
        inv_awq_end : assert (!awq_entry[place].frame_end || ((awq_id[place] != u_read.u_dma.send_id_q) &&
            (SUM_W'(issued(awq_id[place])) + SUM_W'(awq_before[place]) +
            (awq_entry[place].marker ? '0 : SUM_W'(awq_entry[place].len) + 1'b1) ==
            SUM_W'(total_beats(awq_id[place])))));
      end
    end
  end

  always_comb begin
    if (u_read.u_dma.rst_n) begin
      inv_write_window : assert (age_of(u_read.u_dma.write_id_q) <= age_of(u_read.u_dma.send_id_q));
      inv_resp_written : assert ((resp_ends == '0) || (age_of(u_read.u_dma.aw_id) >= resp_ends));
      inv_stage_frame : assert (u_read.u_dma.send_id_q == build_id + ID_W'(stage_end));
      inv_stage_one : assert (!(u_read.u_dma.u_writeback.beat_valid_q && u_read.u_dma.u_writeback.beat_end_only_q));
      inv_stage_idle : assert (!stage_end || ((u_read.u_dma.send_count_q == '0) && !u_read.u_dma.u_writeback.half_valid_q));
      inv_half : assert (u_read.u_dma.u_writeback.half_valid_q == u_read.u_dma.send_count_q[0]);
      inv_rec_slot : assert ((u_read.u_dma.send_count_q == '0) || (u_read.u_dma.u_writeback.rec_slot_q ==
          {base_beat(u_read.u_dma.send_id_q), 1'b0} + (BEAT_W + 1)'(u_read.u_dma.send_count_q)));
      inv_build_addr : assert (!u_read.u_dma.u_writeback.build_open_q || (u_read.u_dma.u_writeback.build_addr_q ==
          base_beat(build_id) + BEAT_W'(issued(build_id) + build_before)));
      inv_beat_addr : assert (!u_read.u_dma.u_writeback.beat_valid_q || (u_read.u_dma.u_writeback.beat_addr_q ==
          base_beat(build_id) + BEAT_W'(issued(build_id) + build_before + build_beats)));
      inv_build_sum : assert (SUM_W'(issued(build_id)) + SUM_W'(build_before) + SUM_W'(build_beats) +
          SUM_W'(u_read.u_dma.u_writeback.beat_valid_q) == SUM_W'(formed(build_id)));
      inv_write_next : assert (u_read.u_dma.write_next_q <= formed(u_read.u_dma.write_id_q));
      inv_write_lag : assert (age_of(head_id) <= age_of(u_read.u_dma.write_id_q) + 1'b1);
    end
  end

  // write bursts without a B response, counted by the harness and by the writeback
  localparam int unsigned WOUT_W = 5;

  logic [WOUT_W-1:0] bq_writes;

  always_comb begin
    bq_writes = '0;
    for (int place = 0; place < INV_BQ_DEPTH; place++) begin
      bq_writes = bq_writes + WOUT_W'(bq_live[place] && !bq_entry[place].marker);
    end
  end

  always_comb begin
    if (u_read.u_dma.rst_n) begin
      writes_queued : assert ((u_read.u_dma.writes_q == bq_writes) &&
          (WOUT_W'(u_read.u_dma.u_writeback.writes_q) == bq_writes));
    end
  end

  // every frame that has read the watched beat and not yet written it owes it
  logic [BEAT_W-1:0] watch_beat;
  logic [ID_W-1:0] fence_read_id;

  assign watch_beat = u_read.u_dma.watch_q;
  assign fence_read_id = u_read.u_dma.read_id_q;

  // beats of a frame known to be read, less the half beat a cut leaves unsent
  function automatic logic [CNT_W-1:0] read_beats(logic [ID_W-1:0] id);
    if (id != fence_read_id) begin
      return total_beats(id);
    end
    return (u_read.u_dma.read_next_q < total_beats(id)) ? u_read.u_dma.read_next_q : total_beats(id);
  endfunction

  for (genvar place = 0; place < FRAMES; place++) begin : g_owed_frame
    logic [ID_W-1:0] id;
    logic listed;
    logic holds;

    assign id = u_read.u_dma.write_id_q + ID_W'(place);
    assign listed = (id != u_read.u_dma.start_id_q) &&
        (ID_W'(u_read.u_dma.start_id_q - id) >= ID_W'(u_read.u_dma.start_id_q - fence_read_id)) &&
        (ID_W'(u_read.u_dma.start_id_q - id) <= ID_W'(u_read.u_dma.start_id_q -
        u_read.u_dma.write_id_q));
    assign holds = listed && (watch_beat >= base_beat(id)) &&
        ({1'b0, watch_beat} >= {1'b0, base_beat(id)} + (BEAT_W + 1)'(issued(id))) &&
        ({1'b0, watch_beat} < {1'b0, base_beat(id)} + (BEAT_W + 1)'(read_beats(id)));

    always_comb begin
      if (u_read.u_dma.rst_n) begin
        owed_by_reader : assert (!holds || (u_read.u_dma.owed_q && !u_read.u_dma.owed_aw_q &&
            (u_read.u_dma.owed_id_q == id)));
      end
    end
  end

  // the debt lies in its frame, read and not yet written, or written and not yet answered
  logic [ID_W-1:0] owed_id;
  logic owed_written;

  assign owed_id = u_read.u_dma.owed_id_q;
  assign owed_written = ({1'b0, watch_beat} < {1'b0, base_beat(owed_id)} +
      (BEAT_W + 1)'(issued(owed_id)));

  always_comb begin
    if (u_read.u_dma.rst_n && u_read.u_dma.owed_q) begin
      owed_inside : assert ((ID_W'(u_read.u_dma.start_id_q - owed_id) <=
          ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q)) &&
          (watch_beat >= base_beat(owed_id)) &&
          ({1'b0, watch_beat} < {1'b0, base_beat(owed_id)} +
           (BEAT_W + 1)'((u_read.u_dma.frame_total_q[slot(owed_id)] + 1'b1) >> 1)) &&
          (u_read.u_dma.owed_aw_q == owed_written));
      owed_sent : assert (u_read.u_dma.owed_aw_q ||
          (age_of(owed_id) >= age_of(u_read.u_dma.send_id_q)) ||
          ({1'b0, watch_beat} < {1'b0, base_beat(owed_id)} + (BEAT_W + 1)'(total_beats(owed_id))));
      owed_read : assert (u_read.u_dma.owed_aw_q || (owed_id != fence_read_id) ||
          u_read.u_dma.read_watch_below);
    end
  end

  // an AR that waits has passed the fence, so it reads no owed beat
  always_comb begin
    if (u_read.u_dma.rst_n && u_read.u_dma.arvalid) begin
      ar_waiting_clear : assert (!u_read.u_dma.owed_q ||
          (watch_beat < u_read.u_dma.araddr[MODEL_ADDR_W-1:6]) ||
          ({1'b0, watch_beat} > {1'b0, u_read.u_dma.araddr[MODEL_ADDR_W-1:6]} +
           (BEAT_W + 1)'(u_read.u_dma.arlen)));
    end
  end

  // the engine takes only records of beats that its frame has read
  logic [CNT_W-1:0] read_taken;

  always_comb begin
    read_taken = '0;
    if (u_read.u_dma.take_id_q == fence_read_id) begin
      read_taken = u_read.u_dma.take_count_q;
    end else if ((u_read.u_dma.read_beats_q != '0) &&
        (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.take_id_q) <
         ID_W'(u_read.u_dma.start_id_q - fence_read_id))) begin
      read_taken = u_read.u_dma.frame_cut_q[slot(fence_read_id)] ?
          u_read.u_dma.frame_final_q[slot(fence_read_id)] :
          u_read.u_dma.frame_total_q[slot(fence_read_id)];
    end
  end

  always_comb begin
    if (u_read.u_dma.rst_n) begin
      read_unstarted : assert ((u_read.u_dma.read_beats_q != '0) ||
          (fence_read_id == u_read.u_dma.close_id_q - 1'b1));
      // a burst left over after a cut lies beyond the records the frame passes on
      read_extra_beyond : assert (!u_read.u_dma.read_extra_q ||
          ((ID_W'(u_read.u_dma.start_id_q - fence_read_id) <= 3'd2) &&
           u_read.u_dma.frame_cut_q[slot(fence_read_id)] &&
           (u_read.u_dma.frame_final_q[slot(fence_read_id)] != '0) &&
           (u_read.u_dma.frame_final_q[slot(fence_read_id)] <=
            u_read.u_dma.frame_total_q[slot(fence_read_id)]) &&
           ((u_read.u_dma.frame_final_q[slot(fence_read_id)] !=
             u_read.u_dma.frame_total_q[slot(fence_read_id)]) ||
            u_read.u_dma.frame_half_q[slot(fence_read_id)]) &&
           (u_read.u_dma.read_next_q >= total_beats(fence_read_id))));
      read_covers_taken : assert ((CNT_W + 1)'(read_taken) <= {u_read.u_dma.read_next_q, 1'b0});
    end
  end

  // a fetch that reads without the fence follows only closed frames
  logic [ID_W-1:0] fetch_id;

  assign fetch_id = u_read.u_dma.start_id_q - 1'b1 - ID_W'(u_read.u_dma.u_fetch.start_held_q);

  always_comb begin
    if (u_read.u_dma.rst_n) begin
      unfenced_closed : assert (u_read.u_dma.u_fetch.prev_valid_q ||
          (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q) <=
           ID_W'(u_read.u_dma.start_id_q - fetch_id)));
    end
  end

  // sequence numbers and tags of the frames, from the engine to the fence
  function automatic logic [FRAME_SEQ_W-1:0] seq_of(logic [ID_W-1:0] id);
    return u_read.u_dma.frame_seq_q[slot(id)];
  endfunction

  logic [ID_W-1:0] bq_id[INV_BQ_DEPTH];
  logic [ID_W-1:0] fence_id;
  logic stage_busy;

  always_comb begin
    bq_id[0] = u_read.u_dma.close_id_q + ID_W'(u_read.u_dma.u_writeback.close_pending_q);
    for (int place = 1; place < INV_BQ_DEPTH; place++) begin
      bq_id[place] = bq_id[place-1] + ID_W'(bq_entry[place-1].frame_end);
    end
  end

  assign fence_id = u_read.u_dma.close_id_q - ID_W'(u_read.u_dma.u_writeback.fence_closed_q);
  assign stage_busy = u_read.u_dma.u_writeback.beat_valid_q ||
      u_read.u_dma.u_writeback.beat_end_only_q || u_read.u_dma.u_writeback.build_open_q;

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_seq
    always_comb begin
      if (u_read.u_dma.rst_n && awq_live[place]) begin
        awq_seq : assert ((awq_entry[place].seq == seq_of(awq_id[place])) &&
            (awq_entry[place].tag == !awq_id[place][0]));
      end
    end
  end

  for (genvar place = 0; place < INV_BQ_DEPTH; place++) begin : g_bq_seq
    always_comb begin
      if (u_read.u_dma.rst_n && bq_live[place]) begin
        bq_frame : assert (bq_entry[place].frame_end ?
            (age_of(bq_id[place]) < age_of(u_read.u_dma.send_id_q)) :
            ((age_of(bq_id[place]) < age_of(u_read.u_dma.send_id_q)) ||
             ((bq_id[place] == u_read.u_dma.send_id_q) && (u_read.u_dma.send_count_q != '0))));
        bq_seq : assert ((bq_entry[place].seq == seq_of(bq_id[place])) &&
            (bq_entry[place].tag == !bq_id[place][0]));
      end
    end
  end

  always_comb begin
    if (u_read.u_dma.rst_n) begin
      intake_seq : assert ((u_read.u_dma.send_count_q == '0) ||
          ((u_read.u_dma.u_writeback.frame_seq_q == seq_of(u_read.u_dma.send_id_q)) &&
           (u_read.u_dma.u_writeback.frame_tag_q == !u_read.u_dma.send_id_q[0])));
      intake_open : assert (u_read.u_dma.u_writeback.frame_open_q == (u_read.u_dma.send_count_q != '0));
      intake_idle : assert ((u_read.u_dma.send_count_q != '0) ||
          (u_read.u_dma.u_writeback.frame_tag_q == u_read.u_dma.send_id_q[0]));
      stage_seq : assert (!stage_busy ||
          ((u_read.u_dma.u_writeback.beat_seq_q == seq_of(build_id)) &&
           (u_read.u_dma.u_writeback.beat_tag_q == !build_id[0])));
      fence_seq : assert (!u_read.u_dma.u_writeback.fence_valid_q ||
          ((u_read.u_dma.u_writeback.fence_tag_q == !fence_id[0]) &&
           ((ID_W'(u_read.u_dma.start_id_q - fence_id) > ID_W'(FRAMES)) ||
            (u_read.u_dma.u_writeback.fence_seq_q == seq_of(fence_id)))));
      fence_flags : assert (u_read.u_dma.u_writeback.fence_open_q != u_read.u_dma.u_writeback.fence_closed_q);
      fence_frame_sent : assert (u_read.u_dma.u_writeback.fence_closed_q ||
          ((u_read.u_dma.close_id_q != u_read.u_dma.start_id_q) &&
           ((u_read.u_dma.close_id_q != u_read.u_dma.send_id_q) || (u_read.u_dma.send_count_q != '0))));
      fence_reset : assert (u_read.u_dma.u_writeback.fence_valid_q ||
          (u_read.u_dma.u_writeback.fence_closed_q && !u_read.u_dma.u_writeback.fence_open_q &&
           !u_read.u_dma.u_writeback.close_pending_q &&
           (u_read.u_dma.u_writeback.reported_q == '0) && (u_read.u_dma.u_writeback.target_q == '0)));
      walker_range : assert ((u_read.u_dma.u_writeback.reported_q <= u_read.u_dma.u_writeback.target_q) &&
          (u_read.u_dma.u_writeback.target_q <= COORD_W'(MAX_LINES)));
      fetch_seq : assert (!u_read.u_dma.u_fetch.had_frame_q ||
          (u_read.u_dma.u_fetch.frame_seq_q == seq_of(fetch_id)));
      prev_seq : assert (!u_read.u_dma.u_fetch.prev_valid_q ||
          ((u_read.u_dma.u_fetch.prev_seq_q == seq_of(fetch_id - 1'b1)) &&
           (seq_of(fetch_id) == u_read.u_dma.u_fetch.prev_seq_q + 1'b1)));
      start_seq_next : assert (!u_read.u_dma.fc_model_seen_q || u_read.u_dma.fc_after_bypass_q ||
          (u_read.u_dma.fc_seq_q == seq_of(u_read.u_dma.start_id_q - 1'b1) + 1'b1));
      start_unseen : assert (u_read.u_dma.fc_model_seen_q ||
          (u_read.u_dma.start_id_q == u_read.u_dma.close_id_q));
      held_seq : assert (!u_read.u_dma.u_fetch.start_held_q ||
          (u_read.u_dma.u_fetch.start_seq_q == seq_of(u_read.u_dma.start_id_q - 1'b1)));
    end
  end

  // line counts from the record position to the walker
  logic [COORD_W-1:0] send_lines;

  assign send_lines = frame_lines_q[slot(u_read.u_dma.send_id_q)];

  always_comb begin
    if (u_read.u_dma.rst_n) begin
      send_origin : assert ((u_read.u_dma.send_count_q != '0) ||
          ((u_read.u_dma.send_x_q == '0) && (u_read.u_dma.send_y_q == '0)));
      send_position : assert ((u_read.u_dma.send_id_q == u_read.u_dma.start_id_q) ||
          ((u_read.u_dma.send_x_q < COORD_W'(u_read.u_dma.frame_pairs_q[slot(u_read.u_dma.send_id_q)])) &&
           (u_read.u_dma.send_y_q <= send_lines) &&
           (16'(u_read.u_dma.send_y_q) * 16'(u_read.u_dma.frame_pairs_q[slot(u_read.u_dma.send_id_q)]) +
            16'(u_read.u_dma.send_x_q) == 16'(u_read.u_dma.send_count_q))));
      half_lines : assert (!u_read.u_dma.u_writeback.half_valid_q ||
          (u_read.u_dma.u_writeback.half_lines_q <= COORD_W'(MAX_LINES)));
      beat_lines : assert (!u_read.u_dma.u_writeback.beat_valid_q ||
          (u_read.u_dma.u_writeback.beat_lines_q <= COORD_W'(MAX_LINES)));
      build_lines : assert (!u_read.u_dma.u_writeback.build_open_q ||
          (u_read.u_dma.u_writeback.build_lines_q <= COORD_W'(MAX_LINES)));
    end
  end

  for (genvar place = 0; place < WB_AWQ_DEPTH; place++) begin : g_awq_lines
    always_comb begin
      if (u_read.u_dma.rst_n && awq_live[place]) begin
        awq_lines : assert (awq_entry[place].marker || (awq_entry[place].lines <= COORD_W'(MAX_LINES)));
      end
    end
  end

  for (genvar place = 0; place < INV_BQ_DEPTH; place++) begin : g_bq_lines
    always_comb begin
      if (u_read.u_dma.rst_n && bq_live[place]) begin
        bq_lines : assert (bq_entry[place].marker || (bq_entry[place].lines <= COORD_W'(MAX_LINES)));
      end
    end
  end

endmodule

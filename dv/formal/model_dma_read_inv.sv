module model_dma_read_fv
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

  model_dma_fv #(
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
  ) u_dma (
      .*
  );

  // the counter widths below fit the small configuration of the proof file only
  localparam int unsigned CNT_W = 8;
  localparam int unsigned SLICE_LAST = MODEL_DATA_W + 1;
  localparam int unsigned BURST_RECS = FETCH_BURST_BEATS * RECS_PER_BEAT;

  function automatic logic [1:0] slot(logic [2:0] id);
    return id[1:0];
  endfunction

  // lengths of the bursts on the port
  logic lengths_ok;

  always_comb begin
    lengths_ok = 1'b1;
    for (int index = 0; index < 4; index++) begin
      if ((3'(index) < 3'(u_dma.mem_bursts_q)) &&
          (u_dma.mem_len_q[2'(u_dma.mem_head_q + 2'(index))] >= 8'(FETCH_BURST_BEATS))) begin
        lengths_ok = 1'b0;
      end
    end
  end

  // frames by start number, as in the harness
  logic [2:0] start_id;
  logic [2:0] take_id;
  logic [2:0] read_id;
  logic [2:0] fetch_id;
  logic held;
  logic reading;
  logic pos_zero;
  logic [2:0] seq;

  assign start_id = u_dma.start_id_q;
  assign take_id = u_dma.take_id_q;
  assign read_id = u_dma.read_id_q;
  assign held = u_dma.u_fetch.start_held_q;
  assign reading = u_dma.u_fetch.reading_q;
  assign seq = u_dma.u_fetch.seq_state_q;
  // the frame that the fetch took last
  assign fetch_id = start_id - 3'd1 - 3'(held);
  assign pos_zero = (u_dma.u_fetch.pos_pair_q == '0) && (u_dma.u_fetch.pos_line_q == '0);

  // records before the fetch's position in its frame
  logic [COORD_W-1:0] fetch_pairs;
  logic [COORD_W-1:0] pos_recs;
  logic [COORD_W-1:0] fetch_total;
  logic [COORD_W-1:0] held_total;

  assign fetch_pairs = COORD_W'(u_dma.u_fetch.frame_pairs_q);
  assign pos_recs = u_dma.u_fetch.pos_pair_q + u_dma.u_fetch.pos_line_q * fetch_pairs;
  assign fetch_total = fetch_pairs * (u_dma.u_fetch.frame_last_line_q + 1'b1);
  assign held_total = COORD_W'(u_dma.u_fetch.start_pairs_q) * u_dma.u_fetch.start_height_q;

  function automatic logic lines_ok(logic [2:0] id);
    lines_ok = 1'b0;
    for (int lines = 1; lines <= MAX_LINES; lines++) begin
      if (COORD_W'(u_dma.frame_total_q[slot(id)]) ==
          COORD_W'(u_dma.frame_pairs_q[slot(id)]) * COORD_W'(lines)) begin
        lines_ok = 1'b1;
      end
    end
  endfunction

  // a frame that the ring holds
  function automatic logic frame_ok(logic [2:0] id);
    return (u_dma.frame_base_q[slot(id)][MODEL_ADDR_W-1:BASE_W] == '0) &&
        (u_dma.frame_base_q[slot(id)][5:0] == '0) &&
        (COORD_W'(u_dma.frame_pairs_q[slot(id)]) >= COORD_W'(FRAME_MIN_WIDTH / 2)) &&
        (COORD_W'(u_dma.frame_pairs_q[slot(id)]) <= COORD_W'(FRAME_MAX_WIDTH / 2)) &&
        (u_dma.frame_total_q[slot(id)] != '0) && lines_ok(id);
  endfunction

  // every frame that the engine has still to take
  logic frames_ok;

  always_comb begin
    frames_ok = 1'b1;
    for (int age = 1; age <= 3; age++) begin
      if ((3'(start_id - take_id) >= 3'(age)) && !frame_ok(start_id - 3'(age))) begin
        frames_ok = 1'b0;
      end
    end
  end

  // records that the fetch holds or has requested, toward the engine, counted from its state
  logic [2:0] slice_count;
  logic [1:0] slice_lasts;
  logic [2:0] track_count;
  logic [3:0] port_beats;
  logic [3:0] kept_beats;
  logic [2:0] kept_singles;
  logic [5:0] pipe_recs;
  logic [7:0] read_issued;
  logic [7:0] owed_recs;

  always_comb begin
    logic last;
    logic [2:0] burst;
    logic [1:0] entry;
    logic [3:0] beats;

    slice_count = 3'(u_dma.u_fetch.u_r_slice.count_q);
    track_count = 3'(u_dma.u_fetch.u_track.count_q);
    slice_lasts = '0;
    kept_beats = '0;
    kept_singles = '0;
    burst = '0;

    // beats in the slice, oldest first
    for (int index = 0; index < 2; index++) begin
      if (3'(index) < slice_count) begin
        last = u_dma.u_fetch.u_r_slice.mem_q[u_dma.u_fetch.u_r_slice.rd_ptr_q ^ 1'(index)][SLICE_LAST];
        if (burst >= 3'(u_dma.u_fetch.drop_bursts_q)) begin
          kept_beats = kept_beats + 1'b1;
          if (last && u_dma.u_fetch.u_track.mem_q[2'(u_dma.u_fetch.u_track.rd_ptr_q + 2'(burst))][0]) begin
            kept_singles = kept_singles + 1'b1;
          end
        end
        if (last) begin
          burst = burst + 1'b1;
          slice_lasts = slice_lasts + 1'b1;
        end
      end
    end

    // beats still to come on the port
    port_beats = '0;
    for (int index = 0; index < 4; index++) begin
      if (3'(index) < 3'(u_dma.mem_bursts_q)) begin
        entry = 2'(u_dma.mem_head_q + 2'(index));
        beats = 4'(u_dma.mem_len_q[entry]) + 1'b1 - ((index == 0) ? 4'(u_dma.mem_beat_q) : 4'd0);
        port_beats = port_beats + beats;
        if (burst >= 3'(u_dma.u_fetch.drop_bursts_q)) begin
          kept_beats = kept_beats + beats;
          if (u_dma.u_fetch.u_track.mem_q[2'(u_dma.u_fetch.u_track.rd_ptr_q + 2'(burst))][0]) begin
            kept_singles = kept_singles + 1'b1;
          end
        end
        burst = burst + 1'b1;
      end
    end

    // words in the buffer and on their way to the hold registers
    pipe_recs = 6'(u_dma.u_fetch.hold_count_q) + 6'({kept_beats, 1'b0}) - 6'(kept_singles);
    if (u_dma.u_fetch.ram_read_q) begin
      pipe_recs = pipe_recs + 6'd2 - 6'(u_dma.u_fetch.side_rdata[1]);
    end
    for (int index = 0; index < 4; index++) begin
      if (3'(index) < 3'(u_dma.u_fetch.stored_q)) begin
        pipe_recs = pipe_recs + 6'd2 -
            6'(u_dma.u_fetch.u_buffer_side.g_flops.mem_q[2'(u_dma.u_fetch.rd_ptr_q + 2'(index))][1]);
      end
    end
  end

  // records that the harness has seen requested and not taken
  assign read_issued = (u_dma.read_next_q == u_dma.read_beats_q) ? u_dma.frame_total_q[slot(read_id)] :
      {u_dma.read_next_q[6:0], 1'b0};
  assign owed_recs = (take_id == read_id) ? (read_issued - u_dma.take_count_q) :
      (take_id == read_id - 3'd1) ? (u_dma.frame_total_q[slot(take_id)] - u_dma.take_count_q + read_issued) :
      8'd0;

  always_comb begin
    if (u_dma.rst_n) begin
      // bursts and beats on their way through the fetch
      port_bursts : assert ((3'(u_dma.u_fetch.outstanding) == 3'(u_dma.mem_bursts_q)) &&
          (u_dma.mem_bursts_q <= 4'(FETCH_OUTSTANDING)) &&
          (u_dma.mem_tail_q == 2'(u_dma.mem_head_q + 2'(u_dma.mem_bursts_q))));
      port_room : assert (!u_dma.u_fetch.ar_valid_q || (u_dma.mem_bursts_q < 4'(FETCH_OUTSTANDING)));
      port_beat : assert (((u_dma.mem_bursts_q == '0) && (u_dma.mem_beat_q == '0)) ||
          ((u_dma.mem_bursts_q != '0) && (u_dma.mem_beat_q <= u_dma.mem_len_q[u_dma.mem_head_q])));
      port_lengths : assert (lengths_ok);
      track_bursts : assert (track_count == 3'(slice_lasts) + 3'(u_dma.mem_bursts_q));
      slice_open : assert ((slice_count == '0) || (u_dma.u_fetch.u_r_slice.mem_q[
          u_dma.u_fetch.u_r_slice.rd_ptr_q ^ 1'(slice_count - 1'b1)][SLICE_LAST] ==
          (u_dma.mem_beat_q == '0)));
      slice_range : assert ((slice_count <= 3'd2) && (u_dma.u_fetch.u_track.count_q <= 3'd4));
      track_pointers : assert (2'(u_dma.u_fetch.u_track.wr_ptr_q - u_dma.u_fetch.u_track.rd_ptr_q) ==
          2'(track_count));
      slice_pointers : assert (1'(u_dma.u_fetch.u_r_slice.wr_ptr_q - u_dma.u_fetch.u_r_slice.rd_ptr_q) ==
          1'(slice_count));
      drop_range : assert ((u_dma.u_fetch.ar_valid_q && !reading) ?
          (u_dma.u_fetch.drop_bursts_q == 3'(track_count) + 3'd1) :
          (u_dma.u_fetch.drop_bursts_q <= 3'(track_count)));
      reserved_beats : assert (4'(u_dma.u_fetch.reserved_q) == (u_dma.u_fetch.ar_valid_q ?
          4'(u_dma.u_fetch.ar_beats_q) : 4'd0) + 4'(slice_count) + port_beats);
      used_words : assert ((4'(u_dma.u_fetch.used_q) ==
          4'(u_dma.u_fetch.reserved_q) + 4'(u_dma.u_fetch.stored_q)) && (u_dma.u_fetch.used_q <= 3'd4));
      buffer_pointers : assert (2'(u_dma.u_fetch.wr_ptr_q - u_dma.u_fetch.rd_ptr_q) ==
          2'(u_dma.u_fetch.stored_q));
      hold_room : assert (u_dma.u_fetch.hold_count_q + (u_dma.u_fetch.ram_read_q ? 3'd2 : 3'd0) <= 3'd4);
      hold_pointers : assert (2'(u_dma.u_fetch.hold_wr_q - u_dma.u_fetch.hold_rd_q) ==
          2'(u_dma.u_fetch.hold_count_q));
      take_read : assert ((take_id == read_id - 3'd1) || (take_id == read_id) ||
          ((take_id == read_id + 3'd1) && (u_dma.take_count_q == '0)));
      read_none : assert ((u_dma.read_next_q != '0) || ((take_id == read_id + 3'd1) &&
          (u_dma.read_beats_q == '0)));
      records_owed : assert (8'(pipe_recs) == owed_recs);
    end
  end

  always_comb begin
    if (u_dma.rst_n) begin
      // frame controller state
      open_uncut : assert (!u_dma.fc_open_q || !u_dma.frame_cut_q[slot(start_id - 3'd1)]);
      cut_remembered : assert (!u_dma.frame_cut_q[slot(start_id - 3'd1)] || u_dma.fc_prev_cut_q ||
          u_dma.fc_after_bypass_q);
      bypass_drained : assert (!u_dma.fc_after_bypass_q || ((take_id == start_id) && !held &&
          !reading && !u_dma.u_fetch.ar_valid_q && !u_dma.fc_open_q));
      prev_cut_marked : assert (!u_dma.fc_prev_cut_q || (u_dma.frame_cut_q[slot(start_id - 3'd1)] &&
          !u_dma.fc_open_q && !u_dma.fc_after_bypass_q));
      closed_taken : assert (u_dma.fc_open_q || u_dma.last_taken_one);
      take_frame : assert ((take_id == start_id) || (frame_ok(take_id) &&
          (!u_dma.frame_cut_q[slot(take_id)] || ((u_dma.frame_final_q[slot(take_id)] != '0) &&
           (u_dma.frame_final_q[slot(take_id)] <= u_dma.frame_total_q[slot(take_id)])))));
      started_frames : assert (frames_ok);
      take_count_range : assert (((take_id != start_id) && (u_dma.take_count_q <= u_dma.frame_total_q[slot(take_id)])) ||
          (u_dma.take_count_q == '0));
      seq_state_range : assert (u_dma.u_fetch.seq_state_q <= 3'd6);

      // start held by the fetch
      held_open : assert (!held || (u_dma.fc_open_q && !u_dma.frame_cut_q[slot(start_id - 3'd1)] &&
          (take_id != start_id) && ((take_id != start_id - 3'd1) || (u_dma.take_count_q == '0))));
      held_prev_cut : assert (!held || !u_dma.frame_cut_q[slot(start_id - 3'd2)] ||
          u_dma.u_fetch.start_prev_cut_q || (take_id == start_id - 3'd1));
      held_take : assert (!held || (take_id != fetch_id - 3'd1));

      // the engine against the frame read, never behind the frame before it nor past the last start
      take_near : assert (3'(take_id - (fetch_id - 3'd1)) <= 3'(start_id - (fetch_id - 3'd1)));
      take_past_cut : assert (!u_dma.frame_cut_q[slot(fetch_id - 3'd1)] || (take_id != fetch_id - 3'd1));
      take_past_read : assert ((take_id != fetch_id + 3'd1) || !reading);
      cut_seen : assert (!u_dma.u_fetch.cut_seen_q || !reading && ((take_id != fetch_id - 3'd1) &&
          (take_id != fetch_id)));

      // the harness's read bookkeeping against the sequencer
      issue_state : assert (!u_dma.u_fetch.ar_valid_q || (u_dma.u_fetch.seq_state_q == 3'd6));
      read_first : assert (!reading || !pos_zero || ((read_id == fetch_id - 3'd1) && u_dma.read_done));
      read_frame : assert ((reading && pos_zero) || (read_id == fetch_id));
      read_partial : assert (!reading || pos_zero || !u_dma.read_done);
      read_pending : assert (!u_dma.u_fetch.ar_valid_q || (reading && pos_zero) || !u_dma.read_done);
      // geometry of the held and the read frame
      held_frame : assert (!held || (frame_ok(start_id - 3'd1) &&
          (u_dma.u_fetch.start_base_q == u_dma.frame_base_q[slot(start_id - 3'd1)]) &&
          (u_dma.u_fetch.start_pairs_q == u_dma.frame_pairs_q[slot(start_id - 3'd1)]) &&
          (u_dma.u_fetch.start_height_q >= 1) &&
          (u_dma.u_fetch.start_height_q <= COORD_W'(MAX_LINES)) &&
          (held_total == COORD_W'(u_dma.frame_total_q[slot(start_id - 3'd1)]))));
      fetch_frame : assert (!u_dma.u_fetch.had_frame_q || (frame_ok(fetch_id) &&
          (u_dma.u_fetch.frame_pairs_q == u_dma.frame_pairs_q[slot(fetch_id)]) &&
          (u_dma.u_fetch.frame_last_line_q < COORD_W'(MAX_LINES)) &&
          (fetch_total == COORD_W'(u_dma.frame_total_q[slot(fetch_id)]))));
      fetch_started : assert (u_dma.u_fetch.had_frame_q || (!reading && !u_dma.u_fetch.ar_valid_q &&
          (read_id == fetch_id) && (u_dma.read_next_q == '0) && (u_dma.read_beats_q == '0)));

      // position of the sequencer in its frame
      pos_range : assert (!u_dma.u_fetch.had_frame_q ||
          ((u_dma.u_fetch.pos_line_q <= u_dma.u_fetch.frame_last_line_q) &&
           (u_dma.u_fetch.pos_pair_q < fetch_pairs)) ||
          ((u_dma.u_fetch.pos_line_q == u_dma.u_fetch.frame_last_line_q + 1'b1) &&
           (u_dma.u_fetch.pos_pair_q == '0) && !reading && !u_dma.u_fetch.ar_valid_q));
      pos_even : assert (!(reading || u_dma.u_fetch.ar_valid_q) || !pos_recs[0]);
      pos_addr : assert (!u_dma.u_fetch.had_frame_q || (u_dma.u_fetch.pos_addr_q ==
          u_dma.frame_base_q[slot(fetch_id)] + MODEL_ADDR_W'({pos_recs, 5'd0})));
      pos_read : assert (!u_dma.u_fetch.had_frame_q || pos_zero ||
          ((u_dma.read_base_q == u_dma.frame_base_q[slot(fetch_id)]) &&
           (u_dma.read_next_q == CNT_W'((pos_recs + 1'b1) >> 1)) &&
           (u_dma.read_beats_q == (u_dma.frame_total_q[slot(fetch_id)] + 1'b1) >> 1)));
      pos_start : assert (!u_dma.u_fetch.had_frame_q || !pos_zero || reading);
      read_count : assert ((u_dma.read_next_q == '0) || ((u_dma.read_next_q <= u_dma.read_beats_q) &&
          (u_dma.read_beats_q == (u_dma.frame_total_q[slot(read_id)] + 1'b1) >> 1)));
      reading_busy : assert (!reading || (u_dma.u_fetch.seq_state_q != 3'd0));
      issue_valid : assert ((u_dma.u_fetch.seq_state_q == 3'd6) == u_dma.u_fetch.ar_valid_q);

      // the sequencer's registers against its position, from the step that sets each
      if (seq >= 3'd2) begin
        calc_cap : assert ((u_dma.u_fetch.cap_recs_q == ((u_dma.u_fetch.page_left < 8'(BURST_RECS)) ?
            3'(u_dma.u_fetch.page_left) : 3'(BURST_RECS))) &&
            (u_dma.u_fetch.line_left_q == fetch_pairs - u_dma.u_fetch.pos_pair_q) &&
            (u_dma.u_fetch.on_last_line_q == (u_dma.u_fetch.pos_line_q == u_dma.u_fetch.frame_last_line_q)) &&
            (u_dma.u_fetch.pos_page_next_q == u_dma.u_fetch.pos_addr_q[MODEL_ADDR_W-1:12] + 1'b1));
      end
      if (seq >= 3'd3) begin
        calc_len : assert (u_dma.u_fetch.burst_recs_q == ((u_dma.u_fetch.on_last_line_q &&
            (u_dma.u_fetch.line_left_q < COORD_W'(u_dma.u_fetch.cap_recs_q))) ?
            3'(u_dma.u_fetch.line_left_q) : u_dma.u_fetch.cap_recs_q));
      end
      if (seq >= 3'd4) begin
        calc_pos : assert ((u_dma.u_fetch.burst_pair_end_q ==
            u_dma.u_fetch.pos_pair_q + COORD_W'(u_dma.u_fetch.burst_recs_q)) &&
            (u_dma.u_fetch.burst_frame_end_q == (u_dma.u_fetch.on_last_line_q &&
             (COORD_W'(u_dma.u_fetch.burst_recs_q) == u_dma.u_fetch.line_left_q))) &&
            (u_dma.u_fetch.burst_next_addr_q ==
             u_dma.u_fetch.pos_addr_q + MODEL_ADDR_W'({u_dma.u_fetch.burst_recs_q, 5'd0})) &&
            (u_dma.u_fetch.ar_addr_q == u_dma.u_fetch.pos_addr_q) &&
            (u_dma.u_fetch.ar_beats_q == 2'((u_dma.u_fetch.burst_recs_q + 1'b1) >> 1)) &&
            (u_dma.u_fetch.ar_single_q == u_dma.u_fetch.burst_recs_q[0]));
      end
      if (seq >= 3'd5) begin
        calc_line : assert (
            (u_dma.u_fetch.burst_pair_end_q > fetch_pairs) ?
            ((u_dma.u_fetch.burst_last_line_q == u_dma.u_fetch.pos_line_q + 1'b1) &&
             (u_dma.u_fetch.burst_next_pair_q == u_dma.u_fetch.burst_pair_end_q - fetch_pairs) &&
             (u_dma.u_fetch.burst_next_line_q == u_dma.u_fetch.pos_line_q + 1'b1)) :
            (u_dma.u_fetch.burst_pair_end_q == fetch_pairs) ?
            ((u_dma.u_fetch.burst_last_line_q == u_dma.u_fetch.pos_line_q) &&
             (u_dma.u_fetch.burst_next_pair_q == '0) &&
             (u_dma.u_fetch.burst_next_line_q == u_dma.u_fetch.pos_line_q + 1'b1)) :
            ((u_dma.u_fetch.burst_last_line_q == u_dma.u_fetch.pos_line_q) &&
             (u_dma.u_fetch.burst_next_pair_q == u_dma.u_fetch.burst_pair_end_q) &&
             (u_dma.u_fetch.burst_next_line_q == u_dma.u_fetch.pos_line_q)));
      end

      read_cut : assert (!u_dma.read_cut_q || ((read_id != fetch_id) || !reading) &&
          u_dma.frame_cut_q[slot(read_id)] && (take_id == read_id + 3'd1));
      read_extra : assert (!u_dma.read_extra_q || (u_dma.read_cut_q && u_dma.u_fetch.ar_valid_q &&
          !reading && (read_id == fetch_id)));
      pending_cut : assert (!u_dma.u_fetch.ar_valid_q || reading || u_dma.read_extra_q);
      read_idle : assert (reading || u_dma.u_fetch.ar_valid_q || u_dma.read_done);
    end
  end

`ifdef FENCE_INV
  // the debt on the watched beat
  always_comb begin
    if (u_dma.rst_n) begin
      owed_frame : assert (!u_dma.owed_q || ((u_dma.owed_id_q != start_id) &&
          (3'(start_id - u_dma.owed_id_q) >= 3'(start_id - read_id))));
      owed_write : assert (u_dma.owed_q || !u_dma.owed_aw_q);
      owed_ahead : assert (!u_dma.owed_aw_q || (u_dma.owed_ahead_q < u_dma.writes_q));
    end
  end
`endif

endmodule

`ifdef GLUE_CHECK
`define LEMMA assert
`else
`define LEMMA assume
`endif

module model_dma_joint_fv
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

  localparam int unsigned ID_W = 3;
  localparam int unsigned FRAMES = 4;
  localparam int unsigned REC_CNT_W = 16;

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

  function automatic logic [1:0] slot(logic [ID_W-1:0] id);
    return id[1:0];
  endfunction

  logic rst_n;
  egb_fence_t fence;

  assign rst_n = u_read.u_dma.rst_n;
  assign fence = u_read.u_dma.fence;

  // the fetch's lemma, proved by its own task
  fetch_fence_lemma #(
      .ASSUME   (1'b1),
      .MAX_LINES(MAX_LINES),
      .REC_CNT_W(REC_CNT_W)
  ) u_fetch_lemma (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (u_read.u_dma.fetch_start),
      .start_base  (start_base),
      .start_width (start_width),
      .start_height(start_height),
      .start_seq   (u_read.u_dma.fc_seq_q),
      .start_geom  (u_read.u_dma.start_geom),
      .take        (u_read.u_dma.u_fetch.start_take),
      .arvalid     (u_read.u_dma.arvalid),
      .araddr      (u_read.u_dma.araddr),
      .arlen       (u_read.u_dma.arlen),
      .fence       (fence)
  );

  // frame of the fence by start number, counted by its moves
  logic last_valid_q;
  egb_fence_t fence_last_q;
  logic [ID_W-1:0] moves_q;
  logic moved_q;
  logic closed_pulse_last_q;
  logic move;
  logic [ID_W-1:0] fence_id;

  assign move = last_valid_q && fence_last_q.closed && !fence.closed;
  assign fence_id = moves_q - 1'b1 + ID_W'(move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      moves_q <= '0;
      moved_q <= 1'b0;
    end else begin
      last_valid_q <= 1'b1;
      moved_q <= moved_q || move;
      moves_q <= moves_q + ID_W'(move);
    end
  end

  always_ff @(posedge clk) begin
    fence_last_q <= fence;
    closed_pulse_last_q <= u_read.u_dma.closed_pulse;
  end

  // line of the last record of the watched beat in the frame that owes it
  logic [ID_W-1:0] owed_id;
  logic [REC_CNT_W-1:0] owed_rec;
  logic [REC_CNT_W-1:0] owed_total;
  logic [REC_CNT_W-1:0] owed_line;

  assign owed_id = u_read.u_dma.owed_id_q;

  always_comb begin
    owed_total = REC_CNT_W'(u_read.u_dma.frame_total_q[slot(owed_id)]);
    owed_rec = REC_CNT_W'({u_read.u_dma.watch_q - u_read.u_dma.frame_base_q[slot(owed_id)][MODEL_ADDR_W-1:6], 1'b1});
    if (owed_rec >= owed_total) begin
      owed_rec = owed_total - 1'b1;
    end
    owed_line = '0;
    for (int line = 1; line < MAX_LINES; line++) begin
      if (owed_rec >= REC_CNT_W'(u_read.u_dma.frame_pairs_q[slot(owed_id)]) * REC_CNT_W'(line)) begin
        owed_line = REC_CNT_W'(line);
      end
    end
  end

  // the writeback's lemma in the frames of this harness, proved by prove and assumed by buffer
  logic [ID_W-1:0] owed_ahead;

  assign owed_ahead = owed_id - fence_id;

  always_comb begin
    if (rst_n) begin
      if (!last_valid_q) begin
        wb_reset : `LEMMA ((fence.seq == '0) && fence.closed && (fence.lines_done == '0));
      end else if (move) begin
        wb_move : `LEMMA ((fence.lines_done == '0) &&
            (fence.seq == u_read.u_dma.frame_seq_q[slot(fence_id)]));
      end else begin
        wb_hold : `LEMMA ((fence.seq == fence_last_q.seq) &&
            (!fence_last_q.closed || (fence.closed &&
            (fence.lines_done == fence_last_q.lines_done))) &&
            ((fence.lines_done == fence_last_q.lines_done) ||
            (fence.lines_done == fence_last_q.lines_done + 1'b1)));
      end
      wb_open_flag : `LEMMA (fence.open == !fence.closed);
      wb_pulse_open : `LEMMA (!u_read.u_dma.closed_pulse || !fence.closed);
      if (last_valid_q) begin
        wb_pulse_closes : `LEMMA (closed_pulse_last_q == (fence.closed && !fence_last_q.closed));
      end
      // the fence never shows a frame that has passed no record on, nor more lines than it has
      if (moved_q || move) begin
        wb_fence_lines : `LEMMA ((ID_W'(u_read.u_dma.start_id_q - fence_id) > ID_W'(FRAMES)) ||
            (REC_CNT_W'(fence.lines_done) * REC_CNT_W'(u_read.u_dma.frame_pairs_q[slot(fence_id)]) <=
            REC_CNT_W'(u_read.u_dma.frame_total_q[slot(fence_id)])));
        wb_fence_sent : `LEMMA (ID_W'(u_read.u_dma.send_id_q - ID_W'(u_read.u_dma.send_count_q == '0) - fence_id) <=
            ID_W'(FRAMES));
      end
      if (u_read.u_dma.owed_q) begin
        wb_owed : `LEMMA ((ID_W'(owed_id - u_read.u_dma.close_id_q) <
            ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q)) &&
            ((owed_ahead != '0) || (!fence.closed &&
            (REC_CNT_W'(fence.lines_done) <= owed_line))));
      end
    end
  end

  // frames the fetch has taken without a break in sequence numbers
  logic [ID_W-1:0] fetch_id;
  logic [ID_W-1:0] span_q;

  assign fetch_id = u_read.fetch_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q <= '0;
    end else if (u_read.u_dma.u_fetch.start_take) begin
      span_q <= !u_fetch_lemma.take_fenced ? '0 : ((span_q == '1) ? span_q : span_q + 1'b1);
    end
  end

  // helper assertions
  logic [ID_W-1:0] last_id;
  logic [ID_W-1:0] before_id;

  assign last_id = u_read.u_dma.start_id_q - 1'b1;

  // open frames follow each other by one sequence number, since a bypass run waits for them
  logic open_seq_ok;

  always_comb begin
    open_seq_ok = 1'b1;
    for (int age = 1; age < FRAMES; age++) begin
      if (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.close_id_q) > ID_W'(age)) begin
        open_seq_ok = open_seq_ok && (u_read.u_dma.frame_seq_q[slot(u_read.u_dma.close_id_q +
            ID_W'(age))] == u_read.u_dma.frame_seq_q[slot(u_read.u_dma.close_id_q + ID_W'(age - 1))] +
            1'b1);
      end
    end
  end

  // every frame from that of the next write burst on that has read the watched beat and not yet
  // written it owes the beat
  localparam int unsigned BEAT_ADDR_W = MODEL_ADDR_W - 6;
  logic writers_ok;

  always_comb begin
    logic [ID_W-1:0] id;
    logic [BEAT_ADDR_W-1:0] base;
    logic [BEAT_ADDR_W-1:0] beat;
    logic [7:0] recs;
    logic live;
    logic pending;
    logic taken;
    writers_ok = 1'b1;
    for (int age = 0; age < FRAMES; age++) begin
      id = u_read.u_dma.aw_id + ID_W'(age);
      base = u_read.u_dma.frame_base_q[slot(id)][MODEL_ADDR_W-1:6];
      beat = u_read.u_dma.watch_q - base;
      recs = u_read.u_dma.frame_cut_q[slot(id)] ?
          (u_read.u_dma.frame_final_q[slot(id)] - 8'(u_read.u_dma.frame_half_q[slot(id)])) :
          u_read.u_dma.frame_total_q[slot(id)];
      live = (ID_W'(u_read.u_dma.start_id_q - id) != '0) &&
          (ID_W'(u_read.u_dma.start_id_q - id) <= u_read.u_dma.aw_age) &&
          (u_read.u_dma.aw_age != '0) && (u_read.u_dma.aw_age <= ID_W'(FRAMES));
      pending = (u_read.u_dma.watch_q >= base) && (beat < BEAT_ADDR_W'((recs + 1'b1) >> 1)) &&
          ((age != 0) || (beat >= BEAT_ADDR_W'(u_read.u_dma.aw_next)));
      taken = (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.read_id_q) <
          ID_W'(u_read.u_dma.start_id_q - id)) || ((u_read.u_dma.read_id_q == id) &&
          (beat < BEAT_ADDR_W'(u_read.u_dma.read_next_q)));
      if (live && pending && taken) begin
        writers_ok = writers_ok && u_read.u_dma.owed_q && (owed_id == id) &&
            !u_read.u_dma.owed_aw_q;
      end
    end
  end

  // the debt lies inside the records that its frame passes on
  logic owed_inside;
  logic owed_in_frame;

  always_comb begin
    logic [BEAT_ADDR_W-1:0] base;
    logic [7:0] recs;
    base = u_read.u_dma.frame_base_q[slot(owed_id)][MODEL_ADDR_W-1:6];
    recs = u_read.u_dma.frame_cut_q[slot(owed_id)] ?
        (u_read.u_dma.frame_final_q[slot(owed_id)] - 8'(u_read.u_dma.frame_half_q[slot(owed_id)])) :
        u_read.u_dma.frame_total_q[slot(owed_id)];
    owed_inside = (u_read.u_dma.watch_q >= base) &&
        ((u_read.u_dma.watch_q - base) < BEAT_ADDR_W'((recs + 1'b1) >> 1));
    owed_in_frame = (u_read.u_dma.watch_q >= base) && ((u_read.u_dma.watch_q - base) <
        BEAT_ADDR_W'((u_read.u_dma.frame_total_q[slot(owed_id)] + 1'b1) >> 1));
  end

  function automatic logic same_geometry(logic [ID_W-1:0] id, logic [ID_W-1:0] other);
    return (u_read.u_dma.frame_base_q[slot(id)] == u_read.u_dma.frame_base_q[slot(other)]) &&
        (u_read.u_dma.frame_pairs_q[slot(id)] == u_read.u_dma.frame_pairs_q[slot(other)]) &&
        (u_read.u_dma.frame_total_q[slot(id)] == u_read.u_dma.frame_total_q[slot(other)]);
  endfunction
  logic [ID_W-1:0] fence_behind;

  assign before_id = fetch_id - 1'b1;
  assign fence_behind = fetch_id - fence_id;

  always_comb begin
    if (rst_n) begin
      joint_fence_count : assert (fence.closed ? (fence_id == u_read.u_dma.close_id_q - 1'b1) :
          (fence_id == u_read.u_dma.close_id_q));
      joint_fence_seq : assert ((moved_q || move) ? ((ID_W'(u_read.u_dma.start_id_q - fence_id) >
          ID_W'(FRAMES)) || (fence.seq == u_read.u_dma.frame_seq_q[slot(fence_id)])) :
          ((fence.seq == '0) && fence.closed && (fence.lines_done == '0)));
      joint_monitor : assert ((u_fetch_lemma.had_q == u_read.u_dma.u_fetch.had_frame_q) &&
          (!u_fetch_lemma.had_q || ((u_fetch_lemma.frame_seq_q ==
          u_read.u_dma.frame_seq_q[slot(fetch_id)]) && (u_fetch_lemma.frame_base_q ==
          u_read.u_dma.frame_base_q[slot(fetch_id)]) && (u_fetch_lemma.frame_pairs_q ==
          u_read.u_dma.frame_pairs_q[slot(fetch_id)]) && (REC_CNT_W'(u_fetch_lemma.frame_pairs_q) *
          REC_CNT_W'(u_fetch_lemma.frame_height_q) ==
          REC_CNT_W'(u_read.u_dma.frame_total_q[slot(fetch_id)])))));
      joint_held : assert (!u_read.held || ((u_fetch_lemma.held_seq_q ==
          u_read.u_dma.frame_seq_q[slot(last_id)]) && (u_fetch_lemma.held_geom_q ||
          same_geometry(last_id, last_id - 1'b1))));
      joint_fc_geometry : assert (!u_read.u_dma.fc_model_seen_q ||
          (({u_read.u_dma.fc_base_q[MODEL_ADDR_W-1:6], 6'd0} == u_read.u_dma.frame_base_q[slot(last_id)]) &&
          (u_read.u_dma.fc_width_q[COORD_W-1:1] == u_read.u_dma.frame_pairs_q[slot(last_id)]) &&
          (REC_CNT_W'(u_read.u_dma.fc_width_q[COORD_W-1:1]) * REC_CNT_W'(u_read.u_dma.fc_height_q) ==
          REC_CNT_W'(u_read.u_dma.frame_total_q[slot(last_id)]))));
      joint_fenced : assert (!u_fetch_lemma.frame_fenced_q || ((span_q != '0) &&
          (u_fetch_lemma.before_seq_q == u_read.u_dma.frame_seq_q[slot(before_id)]) &&
          (u_fetch_lemma.frame_seq_q == u_fetch_lemma.before_seq_q + 1'b1) &&
          (u_fetch_lemma.frame_geom_q || same_geometry(fetch_id, before_id))));
      joint_span : assert (u_fetch_lemma.had_q ?
          (u_fetch_lemma.frame_fenced_q == (span_q != '0)) : (span_q == '0));
      joint_first : assert (u_fetch_lemma.had_q || ((u_read.u_dma.close_id_q == '0) &&
          (u_read.u_dma.start_id_q == ID_W'(u_read.held)) && !moved_q));
      joint_unseen : assert (u_read.u_dma.fc_model_seen_q || ((u_read.u_dma.start_id_q == '0) &&
          (u_read.u_dma.close_id_q == '0) && !moved_q));
      joint_fc_seq : assert (!u_read.u_dma.fc_model_seen_q || u_read.u_dma.fc_after_bypass_q ||
          (u_read.u_dma.fc_seq_q == u_read.u_dma.frame_seq_q[slot(last_id)] + 1'b1));
      joint_open_seq : assert (open_seq_ok);
      joint_since_unfenced : assert (!u_fetch_lemma.had_q || (span_q == '1) ||
          ((ID_W + 1)'(ID_W'(fetch_id - u_read.u_dma.close_id_q + 1'b1)) <= (ID_W + 1)'(span_q) + 1'b1));
      joint_seen : assert (!u_fetch_lemma.had_q || !u_fetch_lemma.seen_q || ((fence_behind <= span_q) &&
          (fence_behind <= ID_W'(FRAMES)) &&
          (fence.seq == u_fetch_lemma.frame_seq_q - FRAME_SEQ_W'(fence_behind))));
      joint_evidence : assert (!u_fetch_lemma.frame_fenced_q || ((u_fetch_lemma.seen_q ||
          (!u_fetch_lemma.shown_ahead_q &&
          !u_fetch_lemma.shown_closed_q && (u_fetch_lemma.shown_lines_q == '0))) &&
          (!u_fetch_lemma.shown_ahead_q || (fence_id == fetch_id)) &&
          (!u_fetch_lemma.shown_closed_q || (fence_id == fetch_id) ||
          ((fence_id == before_id) && fence.closed)) &&
          ((u_fetch_lemma.shown_lines_q == '0) || (fence_id == fetch_id) ||
          ((fence_id == before_id) && (fence.lines_done >= u_fetch_lemma.shown_lines_q)))));
      joint_writer : assert (writers_ok);
      joint_read_evidence : assert ((u_read.u_dma.read_id_q != fetch_id) ||
          (u_read.u_dma.read_next_q == '0) || !u_fetch_lemma.frame_fenced_q ||
          u_fetch_lemma.shown_ahead_q || u_fetch_lemma.shown_closed_q ||
          (u_fetch_lemma.shown_lines_q != '0));
      joint_read_fence : assert ((u_read.u_dma.read_next_q == '0) ||
          (ID_W'(fetch_id - u_read.u_dma.read_id_q) >= span_q) ||
          ((4)'(ID_W'(fetch_id - fence_id)) <= (4)'(ID_W'(fetch_id - u_read.u_dma.read_id_q)) + 1'b1));
      joint_owed_inside : assert (!u_read.u_dma.owed_q || (owed_in_frame && (owed_inside ||
          (ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.send_id_q) >=
          ID_W'(u_read.u_dma.start_id_q - owed_id)))));
      joint_read_start : assert ((u_read.u_dma.read_next_q != '0) || ((u_read.u_dma.read_id_q == '1) &&
          (u_read.u_dma.take_id_q == '0) && (u_read.u_dma.take_count_q == '0) &&
          (u_read.u_dma.write_id_q == '0) && (u_read.u_dma.write_next_q == '0)));
      joint_read_base : assert ((u_read.u_dma.read_next_q == '0) ||
          (u_read.u_dma.read_base_q == u_read.u_dma.frame_base_q[slot(u_read.u_dma.read_id_q)]));
      joint_read_covers : assert ((u_read.u_dma.read_next_q == '0) ||
          ((u_read.u_dma.read_id_q != u_read.u_dma.take_id_q) ?
          ((ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.take_id_q) >=
          ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.read_id_q)) ||
          ({u_read.u_dma.read_next_q, 1'b0} >= 9'(u_read.u_dma.frame_cut_q[slot(u_read.u_dma.read_id_q)] ?
          u_read.u_dma.frame_final_q[slot(u_read.u_dma.read_id_q)] :
          u_read.u_dma.frame_total_q[slot(u_read.u_dma.read_id_q)]))) :
          ({u_read.u_dma.read_next_q, 1'b0} >= 9'(u_read.u_dma.take_count_q))));
      joint_owed_sent : assert (!u_read.u_dma.owed_q || (u_read.u_dma.owed_aw_q ==
          ((ID_W'(u_read.u_dma.start_id_q - u_read.u_dma.write_id_q) <
          ID_W'(u_read.u_dma.start_id_q - owed_id)) || ((u_read.u_dma.write_id_q == owed_id) &&
          (u_read.u_dma.write_watch_q != '0)))));
      joint_owed : assert (!u_read.u_dma.owed_q || ((ID_W'(fetch_id - owed_id) <= span_q) &&
          (ID_W'(fetch_id - owed_id) < ID_W'(FRAMES)) &&
          (ID_W'(u_read.u_dma.read_id_q - owed_id) <= ID_W'(fetch_id - owed_id)) &&
          ((owed_id != u_read.u_dma.read_id_q) || (u_read.u_dma.read_watch_q != '0))));
    end
  end

`ifdef GLUE_CHECK
  `include "model_dma_glue_inv.sv"
`endif

endmodule

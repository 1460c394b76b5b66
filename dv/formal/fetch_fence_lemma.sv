// a proof that instantiates this with ASSUME set takes the lemma as an assumption
module fetch_fence_lemma
  import egb_pkg::*;
#(
    parameter bit ASSUME = 1'b0,
    parameter int unsigned MAX_LINES = 2,
    parameter int unsigned REC_CNT_W = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic [MODEL_ADDR_W-1:0] start_base,
    input logic [     COORD_W-1:0] start_width,
    input logic [     COORD_W-1:0] start_height,
    input logic [ FRAME_SEQ_W-1:0] start_seq,
    input logic                    start_geom,
    input logic                    take,
    input logic                    arvalid,
    input logic [MODEL_ADDR_W-1:0] araddr,
    input logic [             7:0] arlen,
    input egb_fence_t              fence
);

  // snapshot as the start port gave it, and the frames taken
  logic [MODEL_ADDR_W-1:0] held_base_q;
  logic [PAIR_W-1:0] held_pairs_q;
  logic [COORD_W-1:0] held_height_q;
  logic [FRAME_SEQ_W-1:0] held_seq_q;
  logic held_geom_q;
  logic had_q;
  logic [MODEL_ADDR_W-1:0] frame_base_q;
  logic [PAIR_W-1:0] frame_pairs_q;
  logic [COORD_W-1:0] frame_height_q;
  logic [FRAME_SEQ_W-1:0] frame_seq_q;
  logic frame_geom_q;
  logic frame_fenced_q;
  logic [FRAME_SEQ_W-1:0] before_seq_q;
  logic take_fenced;

  always_ff @(posedge clk) begin
    if (start) begin
      held_base_q <= {start_base[MODEL_ADDR_W-1:6], 6'd0};
      held_pairs_q <= start_width[COORD_W-1:1];
      held_height_q <= start_height;
      held_seq_q <= start_seq;
      held_geom_q <= start_geom;
    end
    if (take) begin
      frame_base_q <= held_base_q;
      frame_pairs_q <= held_pairs_q;
      frame_height_q <= held_height_q;
      frame_geom_q <= held_geom_q;
    end
  end

  // a frame is fenced when it follows the frame taken before it by one sequence number
  assign take_fenced = had_q && (held_seq_q == frame_seq_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      had_q <= 1'b0;
      frame_seq_q <= '0;
      before_seq_q <= '0;
      frame_fenced_q <= 1'b0;
    end else if (take) begin
      had_q <= 1'b1;
      frame_seq_q <= held_seq_q;
      before_seq_q <= frame_seq_q;
      frame_fenced_q <= take_fenced;
    end
  end

  // what the fence has shown since the frame was taken
  logic seen_q;
  logic [FRAME_SEQ_W-1:0] ahead;
  logic shows_ahead;
  logic shows_before;
  logic shown_ahead_q;
  logic shown_closed_q;
  logic [$bits(fence.lines_done)-1:0] shown_lines_q;

  assign ahead = fence.seq - before_seq_q;
  assign shows_ahead = seen_q && (ahead != '0) && !ahead[FRAME_SEQ_W-1];
  assign shows_before = seen_q && (ahead == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      shown_ahead_q <= 1'b0;
      shown_closed_q <= 1'b0;
      shown_lines_q <= '0;
    end else if (take) begin
      seen_q <= take_fenced && (seen_q || !fence.closed);
      shown_ahead_q <= 1'b0;
      shown_closed_q <= 1'b0;
      shown_lines_q <= '0;
    end else begin
      if (!fence.closed) begin
        seen_q <= 1'b1;
      end
      if (shows_ahead) begin
        shown_ahead_q <= 1'b1;
      end
      if (shows_before && fence.closed) begin
        shown_closed_q <= 1'b1;
      end
      if (shows_before && (fence.lines_done > shown_lines_q)) begin
        shown_lines_q <= fence.lines_done;
      end
    end
  end

  // last line that a record of the burst on AR belongs to
  logic [MODEL_ADDR_W-1:0] offset;
  logic [REC_CNT_W-1:0] first_rec;
  logic [REC_CNT_W-1:0] last_rec;
  logic [REC_CNT_W-1:0] total;
  logic [REC_CNT_W-1:0] last_line;

  always_comb begin
    offset = araddr - frame_base_q;
    first_rec = REC_CNT_W'(offset >> 5);
    total = REC_CNT_W'(frame_pairs_q) * REC_CNT_W'(frame_height_q);
    last_rec = first_rec + REC_CNT_W'({arlen, 1'b1});
    if ((offset >> 5) >= MODEL_ADDR_W'(total) || (last_rec >= total) || (last_rec < first_rec)) begin
      last_rec = total - 1'b1;
    end
    last_line = '0;
    for (int line = 1; line < MAX_LINES; line++) begin
      if (last_rec >= REC_CNT_W'(frame_pairs_q) * REC_CNT_W'(line)) begin
        last_line = REC_CNT_W'(line);
      end
    end
  end

  logic allowed;

  assign allowed = !frame_fenced_q || shown_ahead_q || shown_closed_q ||
      (!frame_geom_q && (REC_CNT_W'(shown_lines_q) > last_line));

  always_comb begin
    if (rst_n && arvalid) begin
      if (ASSUME) begin
        fence_shown_assumed : assume (had_q && allowed);
      end else begin
        fence_shown : assert (had_q && allowed);
      end
    end
  end

endmodule

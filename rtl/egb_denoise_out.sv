module egb_denoise_out
  import egb_pkg::*;
  import egb_denoise_pkg::*;
#(
    // the integration name of the parameter matches the package constant it defaults to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                mix_out_valid,
    input  egb_denoise_beat_t                   mix_out_beat,
    input  logic                                mix_out_cut_eof,
    output logic                                out_mix_room,
    output logic                                out_mix_empty,
    output logic                                m_axis_video_tvalid,
    input  logic                                m_axis_video_tready,
    output logic              [AXIS_DATA_W-1:0] m_axis_video_tdata,
    output logic                                m_axis_video_tuser,
    output logic                                m_axis_video_tlast,
    output logic                                denoise_fc_eof
);

  localparam int unsigned LINE_WORDS = (MAX_WIDTH + OUT_BEATS - 1) / OUT_BEATS;
  localparam int unsigned RAM_DEPTH = 2 * LINE_WORDS + 4;
  localparam int unsigned ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned WORDS_W = $clog2(RAM_DEPTH + 1);
  localparam int unsigned LINES_W = WORDS_W;
  localparam int unsigned ROOM_MARGIN = 4;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [OUT_INDEX_W-1:0] INDEX_LAST = OUT_INDEX_W'(OUT_BEATS - 1);
  localparam int unsigned INDEX_SPAN = 2 ** OUT_INDEX_W;

  typedef egb_denoise_beat_t [OUT_BEATS-1:0] word_t;

  // packing
  word_t pack_q;
  logic [OUT_INDEX_W-1:0] pack_count_q;
  logic pack_done;
  word_t wr_word_q;
  logic wr_valid_q;
  logic wr_tlast_q;
  logic [ADDR_W-1:0] wr_ptr_q;
  logic [WORDS_W-1:0] ram_words_q;
  logic [LINES_W-1:0] lines_ready_q;

  // reading
  logic [ADDR_W-1:0] rd_ptr_q;
  logic rd_req;
  logic rd_inflight_q;
  logic [QUEUE_W-1:0] queue_count_q;
  logic [QUEUE_W-1:0] queue_fill;
  word_t queue_q[QUEUE_DEPTH];
  logic queue_pop;
  logic ram_req;
  logic [ADDR_W-1:0] ram_addr;
  word_t ram_rdata;
  logic [OUT_INDEX_W-1:0] index_q;
  logic in_line_q;
  egb_denoise_beat_t head_beats[INDEX_SPAN];
  egb_denoise_beat_t head;
  logic take;

  // packing, a line always starts a new word
  assign pack_done = mix_out_valid && (mix_out_beat.tlast || (pack_count_q == INDEX_LAST));

  always_ff @(posedge clk) begin
    if (mix_out_valid) begin
      pack_q[pack_count_q] <= mix_out_beat;
    end
    if (pack_done) begin
      wr_word_q <= pack_q;
      wr_word_q[pack_count_q] <= mix_out_beat;
      wr_tlast_q <= mix_out_beat.tlast;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count_q <= '0;
      wr_valid_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_words_q <= '0;
      lines_ready_q <= '0;
      rd_inflight_q <= 1'b0;
      queue_count_q <= '0;
      index_q <= '0;
      in_line_q <= 1'b0;
      denoise_fc_eof <= 1'b0;
    end else begin
      if (pack_done) begin
        pack_count_q <= '0;
      end else if (mix_out_valid) begin
        pack_count_q <= pack_count_q + 1'b1;
      end
      wr_valid_q <= pack_done;
      if (wr_valid_q) begin
        wr_ptr_q <= (wr_ptr_q == ADDR_W'(RAM_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (rd_req) begin
        rd_ptr_q <= (rd_ptr_q == ADDR_W'(RAM_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_words_q <= ram_words_q + WORDS_W'(wr_valid_q) - WORDS_W'(rd_req);
      lines_ready_q <= lines_ready_q + LINES_W'(wr_valid_q && wr_tlast_q)
          - LINES_W'(take && head.tlast);
      rd_inflight_q <= rd_req;
      queue_count_q <= queue_count_q + QUEUE_W'(rd_inflight_q) - QUEUE_W'(queue_pop);
      if (take) begin
        index_q   <= queue_pop ? '0 : index_q + 1'b1;
        in_line_q <= !head.tlast;
      end
      denoise_fc_eof <= (take && head.eof) || mix_out_cut_eof;
    end
  end

  // Reads run three words ahead, because the last word of a line can hold a single beat and a
  // read takes two clocks, or three behind a write, to reach the queue.
  assign rd_req = !wr_valid_q && (ram_words_q != '0)
      && ((32'(queue_count_q) + 32'(rd_inflight_q)) < QUEUE_DEPTH);
  assign ram_req = wr_valid_q || rd_req;
  assign ram_addr = wr_valid_q ? wr_ptr_q : rd_ptr_q;

  egb_ram_1p #(
      .WIDTH($bits(word_t)),
      .DEPTH(RAM_DEPTH)
  ) u_lines (
      .clk  (clk),
      .req  (ram_req),
      .write(wr_valid_q),
      .addr (ram_addr),
      .wdata(wr_word_q),
      .rdata(ram_rdata)
  );

  assign queue_fill = queue_count_q - QUEUE_W'(queue_pop);

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (rd_inflight_q && (queue_fill == QUEUE_W'(entry))) begin
        queue_q[entry] <= ram_rdata;
      end else if (queue_pop && (entry < QUEUE_DEPTH - 1)) begin
        queue_q[entry] <= queue_q[entry+1];
      end
    end
  end

  // the index wraps at the last beat, and index values past it read the last beat
  for (genvar beat = 0; beat < INDEX_SPAN; beat++) begin : g_head
    assign head_beats[beat] = queue_q[0][(beat<OUT_BEATS)?beat : OUT_BEATS-1];
  end

  // a line starts only when all of it is held
  assign head = head_beats[index_q];
  assign m_axis_video_tvalid = (queue_count_q != '0) && (in_line_q || (lines_ready_q != '0));
  assign m_axis_video_tdata = {{(AXIS_DATA_W - 2 * PIX_W) {1'b0}}, head.chroma, head.luma};
  assign m_axis_video_tuser = head.tuser;
  assign m_axis_video_tlast = head.tlast;
  assign take = m_axis_video_tvalid && m_axis_video_tready;
  assign queue_pop = take && (head.tlast || (index_q == INDEX_LAST));

  assign out_mix_room = (32'(ram_words_q) + ROOM_MARGIN) <= RAM_DEPTH;
  assign out_mix_empty = (ram_words_q == '0) && (pack_count_q == '0) && !wr_valid_q
      && (queue_count_q == '0) && !rd_inflight_q;

endmodule

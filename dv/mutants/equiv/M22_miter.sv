module m22_miter
  import egb_pkg::*;
#(
    parameter int unsigned WB_CREDITS = 64
) (
    input logic                                clk,
    input logic                                rst_in_n,
    input logic                                eng_wb_valid,
    input egb_wb_rec_t                         eng_wb_rec,
    input logic        [1:0][MODEL_ADDR_W-1:0] snap_base,
    input logic        [1:0][ FRAME_SEQ_W-1:0] snap_seq,
    input logic                                awready,
    input logic                                wready,
    input logic                                bvalid,
    input logic        [   MODEL_ID_W-1:0]     bid,
    input logic        [              1:0]     bresp
);

  localparam int unsigned CREDIT_W = $clog2(WB_CREDITS + 1);
  localparam int unsigned AWQ_DEPTH = 64;
  localparam int unsigned AWQ_PTR_W = 6;
  localparam int unsigned BQ_DEPTH = 20;
  localparam int unsigned BQ_PTR_W = 5;
  localparam int unsigned BUF_WORDS = 64;
  localparam int unsigned LEN_W = $clog2(BURST_MAX_BEATS);

  // the writeback's queue entries, field for field
  typedef struct packed {
    logic                    marker;
    logic [MODEL_ADDR_W-7:0] beat_addr;
    logic [LEN_W-1:0]        len;
    logic                    half;
    logic [COORD_W-1:0]      lines;
    logic                    tail;
    logic                    frame_end;
    logic                    tag;
    logic [FRAME_SEQ_W-1:0]  seq;
  } burst_desc_t;

  typedef struct packed {
    logic                   marker;
    logic [COORD_W-1:0]     lines;
    logic                   tail;
    logic                   frame_end;
    logic                   tag;
    logic [FRAME_SEQ_W-1:0] seq;
  } bdesc_t;

  typedef struct packed {
    logic credit;
    egb_fence_t fence;
    logic line_valid;
    egb_line_done_t line;
    logic closed;
    logic write_error;
    logic awvalid;
    logic [MODEL_ID_W-1:0] awid;
    logic [MODEL_ADDR_W-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awlock;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic [3:0] awqos;
    logic wvalid;
    logic [MODEL_DATA_W-1:0] wdata;
    logic [MODEL_BEAT_BYTES-1:0] wstrb;
    logic wlast;
    logic bready;
  } ports_t;

  logic started_q = 1'b0;
  logic between_q;
  logic [CREDIT_W-1:0] credits_q;
  logic rst_n;
  logic frame_end;
  egb_snap_t [1:0] eng_snap;
  ports_t gold;
  ports_t gate;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && rst_in_n;

  always_comb begin
    eng_snap = '0;
    for (int parity = 0; parity < 2; parity++) begin
      eng_snap[parity].cfg.model_base = snap_base[parity];
      eng_snap[parity].seq = snap_seq[parity];
    end
  end

  // engine side of the interface
`ifdef NO_EOF_RULE
  assign frame_end = eng_wb_rec.cut;
`else
  assign frame_end = eng_wb_rec.cut || eng_wb_rec.eof;
`endif

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      between_q <= 1'b1;
      credits_q <= CREDIT_W'(WB_CREDITS);
    end else begin
      credits_q <= credits_q - CREDIT_W'(eng_wb_valid) + CREDIT_W'(gold.credit);
      if (eng_wb_valid) begin
        between_q <= frame_end;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!eng_wb_valid);
    end else if (eng_wb_valid) begin
      assume (credits_q != '0);
      if (!eng_wb_rec.cut) begin
        assume (eng_wb_rec.sof == between_q);
      end
    end
  end

  egb_writeback #(
      .WB_CREDITS(WB_CREDITS)
  ) u_gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_wb_valid       (eng_wb_valid),
      .eng_wb_rec         (eng_wb_rec),
      .wb_eng_credit      (gold.credit),
      .eng_snap           (eng_snap),
      .wb_fetch_fence     (gold.fence),
      .wb_fc_line_valid   (gold.line_valid),
      .wb_fc_line         (gold.line),
      .wb_fc_closed       (gold.closed),
      .wb_regs_write_error(gold.write_error),
      .m_axi_model_awvalid(gold.awvalid),
      .m_axi_model_awready(awready),
      .m_axi_model_awid   (gold.awid),
      .m_axi_model_awaddr (gold.awaddr),
      .m_axi_model_awlen  (gold.awlen),
      .m_axi_model_awsize (gold.awsize),
      .m_axi_model_awburst(gold.awburst),
      .m_axi_model_awlock (gold.awlock),
      .m_axi_model_awcache(gold.awcache),
      .m_axi_model_awprot (gold.awprot),
      .m_axi_model_awqos  (gold.awqos),
      .m_axi_model_wvalid (gold.wvalid),
      .m_axi_model_wready (wready),
      .m_axi_model_wdata  (gold.wdata),
      .m_axi_model_wstrb  (gold.wstrb),
      .m_axi_model_wlast  (gold.wlast),
      .m_axi_model_bvalid (bvalid),
      .m_axi_model_bready (gold.bready),
      .m_axi_model_bid    (bid),
      .m_axi_model_bresp  (bresp)
  );

  egb_writeback_gate #(
      .WB_CREDITS(WB_CREDITS)
  ) u_gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_wb_valid       (eng_wb_valid),
      .eng_wb_rec         (eng_wb_rec),
      .wb_eng_credit      (gate.credit),
      .eng_snap           (eng_snap),
      .wb_fetch_fence     (gate.fence),
      .wb_fc_line_valid   (gate.line_valid),
      .wb_fc_line         (gate.line),
      .wb_fc_closed       (gate.closed),
      .wb_regs_write_error(gate.write_error),
      .m_axi_model_awvalid(gate.awvalid),
      .m_axi_model_awready(awready),
      .m_axi_model_awid   (gate.awid),
      .m_axi_model_awaddr (gate.awaddr),
      .m_axi_model_awlen  (gate.awlen),
      .m_axi_model_awsize (gate.awsize),
      .m_axi_model_awburst(gate.awburst),
      .m_axi_model_awlock (gate.awlock),
      .m_axi_model_awcache(gate.awcache),
      .m_axi_model_awprot (gate.awprot),
      .m_axi_model_awqos  (gate.awqos),
      .m_axi_model_wvalid (gate.wvalid),
      .m_axi_model_wready (wready),
      .m_axi_model_wdata  (gate.wdata),
      .m_axi_model_wstrb  (gate.wstrb),
      .m_axi_model_wlast  (gate.wlast),
      .m_axi_model_bvalid (bvalid),
      .m_axi_model_bready (gate.bready),
      .m_axi_model_bid    (bid),
      .m_axi_model_bresp  (bresp)
  );

  // Outputs, payloads while their valid is high. Bit 0 of each record stands
  // for the data path, which treats every bit alike and which the fault does
  // not reach, because the full width made the solver far slower.
  always_comb begin
    if (rst_n) begin
      credit_same : assert (gold.credit == gate.credit);
      fence_same : assert (gold.fence == gate.fence);
      line_valid_same : assert (gold.line_valid == gate.line_valid);
      line_same : assert (gold.line == gate.line);
      closed_same : assert (gold.closed == gate.closed);
      write_error_same : assert (gold.write_error == gate.write_error);
      awvalid_same : assert (gold.awvalid == gate.awvalid);
      wvalid_same : assert (gold.wvalid == gate.wvalid);
      bready_same : assert (gold.bready == gate.bready);
      aw_same : assert (!gold.awvalid || (gold.awid == gate.awid && gold.awaddr == gate.awaddr &&
          gold.awlen == gate.awlen && gold.awsize == gate.awsize && gold.awburst == gate.awburst &&
          gold.awlock == gate.awlock && gold.awcache == gate.awcache && gold.awprot == gate.awprot &&
          gold.awqos == gate.awqos));
      w_same : assert (!gold.wvalid || (gold.wdata[0] == gate.wdata[0] &&
          gold.wdata[REC_W] == gate.wdata[REC_W] && gold.wstrb == gate.wstrb &&
          gold.wlast == gate.wlast));
    end
  end


`ifndef BOUNDED
`define SAME(name) (u_gold.name == u_gate.name)
`define SAME_DATA(name) (u_gold.name[0] == u_gate.name[0] && u_gold.name[REC_W] == u_gate.name[REC_W])

  // Registers without a reset power up unknown, but alike in both copies: the
  // miter compares one design against a changed copy of itself.
  always_comb begin
    if (!started_q) begin
      assume (`SAME(rec_slot_q) && (u_gold.half_rec_q[0] == u_gate.half_rec_q[0]) && `SAME(half_lines_q) && `SAME(half_eol_q));
      assume (`SAME_DATA(beat_data_q) && `SAME(beat_half_q) && `SAME(beat_addr_q) &&
          `SAME(beat_lines_q) && `SAME(beat_tail_q) && `SAME(beat_end_q) && `SAME(beat_tag_q) &&
          `SAME(beat_seq_q));
      assume (`SAME(build_addr_q) && `SAME(build_len_q) && `SAME(build_lines_q) &&
          `SAME(build_tail_q));
      assume (`SAME_DATA(u_buffer.rdata));
      for (int slot = 0; slot < AWQ_DEPTH; slot++) begin
        assume (`SAME(u_aw_queue.mem_q[slot]));
      end
      for (int slot = 0; slot < BQ_DEPTH; slot++) begin
        assume (`SAME(u_b_queue.mem_q[slot]));
      end
      for (int slot = 0; slot < 16; slot++) begin
        assume (`SAME(u_w_queue.mem_q[slot]));
      end
      for (int slot = 0; slot < 3; slot++) begin
        assume ((`SAME_DATA(u_w_out.mem_q[slot]) &&
            (u_gold.u_w_out.mem_q[slot][MODEL_DATA_W+:2] == u_gate.u_w_out.mem_q[slot][MODEL_DATA_W+:2])));
      end
      for (int slot = 0; slot < BUF_WORDS; slot++) begin
        assume (`SAME_DATA(u_buffer.g_array.mem_q[slot]));
      end
    end
  end

  // queue views
  burst_desc_t awq_gold[AWQ_DEPTH];
  burst_desc_t awq_gate[AWQ_DEPTH];
  bdesc_t bq_gold[BQ_DEPTH];
  bdesc_t bq_gate[BQ_DEPTH];
  logic [AWQ_PTR_W-1:0] awq_rd;
  logic [AWQ_PTR_W-1:0] awq_wr;
  logic [AWQ_PTR_W:0] awq_count;
  logic [BQ_PTR_W-1:0] bq_rd;
  logic [BQ_PTR_W-1:0] bq_wr;
  logic [BQ_PTR_W:0] bq_count;
  logic [AWQ_PTR_W-1:0] awq_pos[AWQ_DEPTH];
  logic [BQ_PTR_W:0] bq_pos[BQ_DEPTH];
  burst_desc_t awq_oldest;
  burst_desc_t awq_newest;
  bdesc_t bq_oldest;
  bdesc_t bq_newest;

  assign awq_rd = u_gold.u_aw_queue.rd_ptr_q;
  assign awq_wr = u_gold.u_aw_queue.wr_ptr_q;
  assign awq_count = u_gold.u_aw_queue.count_q;
  assign bq_rd = u_gold.u_b_queue.rd_ptr_q;
  assign bq_wr = u_gold.u_b_queue.wr_ptr_q;
  assign bq_count = u_gold.u_b_queue.count_q;

  always_comb begin
    for (int slot = 0; slot < AWQ_DEPTH; slot++) begin
      awq_gold[slot] = u_gold.u_aw_queue.mem_q[slot];
      awq_gate[slot] = u_gate.u_aw_queue.mem_q[slot];
      awq_pos[slot] = AWQ_PTR_W'(slot) - awq_rd;
    end
    for (int slot = 0; slot < BQ_DEPTH; slot++) begin
      bq_gold[slot] = u_gold.u_b_queue.mem_q[slot];
      bq_gate[slot] = u_gate.u_b_queue.mem_q[slot];
      bq_pos[slot] = (BQ_PTR_W'(slot) >= bq_rd) ? (BQ_PTR_W + 1)'(BQ_PTR_W'(slot) - bq_rd) :
          (BQ_PTR_W + 1)'(slot + BQ_DEPTH) - (BQ_PTR_W + 1)'(bq_rd);
    end
    awq_oldest = awq_gold[awq_rd];
    awq_newest = awq_gold[awq_wr-1'b1];
    bq_oldest = bq_gold[bq_rd];
    bq_newest = bq_gold[(bq_wr == '0) ? BQ_PTR_W'(BQ_DEPTH - 1) : bq_wr - 1'b1];
  end

  // Every entry, from the last response taken to the frame being received,
  // is told by its tag and frame end flag. An entry that ends a frame is
  // always followed by one of the other tag, so the response after it starts
  // a new frame and never reads the tail flag that the fault inverts.
  logic fence_end;
  logic beat_occupied;
  logic beat_end;
  logic before_awq_end;
  logic before_awq_tag;
  logic before_beat_end;
  logic before_beat_tag;
  logic before_frame_end;
  logic before_frame_tag;

  assign fence_end = u_gold.fence_valid_q && (u_gold.close_pending_q || u_gold.fence_closed_q);
  assign beat_occupied = u_gold.beat_valid_q || u_gold.beat_end_only_q;
  assign beat_end = u_gold.beat_end_q || u_gold.beat_end_only_q;

  always_comb begin
    before_awq_end = (bq_count != '0) ? bq_newest.frame_end : fence_end;
    before_awq_tag = (bq_count != '0) ? bq_newest.tag : u_gold.fence_tag_q;
    before_beat_end = (awq_count != '0) ? awq_newest.frame_end : before_awq_end;
    before_beat_tag = (awq_count != '0) ? awq_newest.tag : before_awq_tag;
    before_frame_end = beat_occupied ? beat_end : before_beat_end;
    before_frame_tag = beat_occupied ? u_gold.beat_tag_q : before_beat_tag;
  end

  always_comb begin
    begin
      // queue pointers
      awq_pointers : assert ((awq_count <= (AWQ_PTR_W + 1)'(AWQ_DEPTH)) &&
          (awq_wr == awq_rd + AWQ_PTR_W'(awq_count)));
      bq_pointers : assert ((bq_count <= (BQ_PTR_W + 1)'(BQ_DEPTH)) &&
          (bq_rd < BQ_PTR_W'(BQ_DEPTH)) && (bq_wr < BQ_PTR_W'(BQ_DEPTH)) &&
          (bq_wr == ((32'(bq_rd) + 32'(bq_count) >= BQ_DEPTH) ?
          BQ_PTR_W'(32'(bq_rd) + 32'(bq_count) - BQ_DEPTH) : BQ_PTR_W'(32'(bq_rd) + 32'(bq_count)))));

      // credits and the reserved burst queue entries
      engine_credits : assert (32'(credits_q) + 32'(u_gold.wb_eng_credit) == 32'(u_gold.credits_out_q));
      entries_reserved : assert (32'(awq_count) + 32'(beat_occupied) + 32'(u_gold.credits_out_q) <=
          AWQ_DEPTH);
      engine_framing : assert (between_q == !u_gold.frame_open_q);

      // tag order
      bq_after_fence : assert (!(fence_end && (bq_count != '0)) || (bq_oldest.tag != u_gold.fence_tag_q));
      awq_after_bq : assert (!(before_awq_end && (awq_count != '0)) || (awq_oldest.tag != before_awq_tag));
      beat_after_awq : assert (!(before_beat_end && beat_occupied) || (u_gold.beat_tag_q != before_beat_tag));
      beat_in_frame : assert (!beat_occupied ||
          ((u_gold.beat_tag_q == u_gold.frame_tag_q) && (u_gold.frame_open_q == !beat_end)));
      frame_after_beat : assert (!before_frame_end || (u_gold.frame_open_q ?
          (u_gold.frame_tag_q != before_frame_tag) : (u_gold.frame_tag_q == before_frame_tag)));
      for (int slot = 0; slot < AWQ_DEPTH; slot++) begin
        assert (!((7'(awq_pos[slot]) + 7'd1 < awq_count) && awq_gold[slot].frame_end) ||
            (awq_gold[AWQ_PTR_W'(slot + 1)].tag != awq_gold[slot].tag));
      end
      for (int slot = 0; slot < BQ_DEPTH; slot++) begin
        assert (!((bq_pos[slot] + 1'b1 < bq_count) && bq_gold[slot].frame_end) ||
            (bq_gold[(slot + 1) % BQ_DEPTH].tag != bq_gold[slot].tag));
      end

      // copies alike but for the tail flags and the error they hold back
      tail_beat : assert (`SAME(beat_tail_q) || !u_gold.beat_valid_q || u_gold.beat_end_q);
      tail_pending : assert (`SAME(pending_err_q) || fence_end);
      for (int slot = 0; slot < AWQ_DEPTH; slot++) begin
        assert ((awq_gold[slot].tail == awq_gate[slot].tail || awq_gold[slot].frame_end) &&
            ({awq_gold[slot].marker, awq_gold[slot].beat_addr, awq_gold[slot].len, awq_gold[slot].half,
              awq_gold[slot].lines, awq_gold[slot].frame_end, awq_gold[slot].tag, awq_gold[slot].seq} ==
             {awq_gate[slot].marker, awq_gate[slot].beat_addr, awq_gate[slot].len, awq_gate[slot].half,
              awq_gate[slot].lines, awq_gate[slot].frame_end, awq_gate[slot].tag, awq_gate[slot].seq}));
      end
      for (int slot = 0; slot < BQ_DEPTH; slot++) begin
        assert ((bq_gold[slot].tail == bq_gate[slot].tail || bq_gold[slot].frame_end) &&
            ({bq_gold[slot].marker, bq_gold[slot].lines, bq_gold[slot].frame_end, bq_gold[slot].tag,
              bq_gold[slot].seq} ==
             {bq_gate[slot].marker, bq_gate[slot].lines, bq_gate[slot].frame_end, bq_gate[slot].tag,
              bq_gate[slot].seq}));
      end

      same_intake : assert (`SAME(frame_open_q) && `SAME(frame_tag_q) && `SAME(frame_seq_q) &&
          `SAME(half_valid_q) && `SAME(rec_slot_q) && (u_gold.half_rec_q[0] == u_gate.half_rec_q[0]) && `SAME(half_lines_q) &&
          `SAME(half_eol_q));
      same_beat : assert (`SAME(beat_valid_q) && `SAME(beat_end_only_q) && `SAME_DATA(beat_data_q) &&
          `SAME(beat_half_q) && `SAME(beat_addr_q) && `SAME(beat_lines_q) && `SAME(beat_end_q) &&
          `SAME(beat_tag_q) && `SAME(beat_seq_q));
      same_build : assert (`SAME(build_open_q) && `SAME(build_addr_q) && `SAME(build_len_q) &&
          `SAME(build_lines_q) && `SAME(build_tail_q));
      same_queues : assert (`SAME(u_aw_queue.wr_ptr_q) && `SAME(u_aw_queue.rd_ptr_q) &&
          `SAME(u_aw_queue.count_q) && `SAME(u_b_queue.wr_ptr_q) && `SAME(u_b_queue.rd_ptr_q) &&
          `SAME(u_b_queue.count_q) && `SAME(u_w_queue.wr_ptr_q) && `SAME(u_w_queue.rd_ptr_q) &&
          `SAME(u_w_queue.count_q) && `SAME(u_w_out.wr_ptr_q) && `SAME(u_w_out.rd_ptr_q) &&
          `SAME(u_w_out.count_q) && `SAME(writes_q));
      for (int slot = 0; slot < 16; slot++) begin
        assert (`SAME(u_w_queue.mem_q[slot]));
      end
      for (int slot = 0; slot < 3; slot++) begin
        assert ((`SAME_DATA(u_w_out.mem_q[slot]) &&
            (u_gold.u_w_out.mem_q[slot][MODEL_DATA_W+:2] == u_gate.u_w_out.mem_q[slot][MODEL_DATA_W+:2])));
      end
      same_buffer : assert (`SAME(wr_ptr_q) && `SAME(rd_ptr_q) && `SAME(words_q) &&
          `SAME(read_beat_q) && `SAME(ram_read_q) && `SAME(ram_read_last_q) &&
          `SAME(ram_read_half_q) && `SAME_DATA(u_buffer.rdata));
      for (int slot = 0; slot < BUF_WORDS; slot++) begin
        assert (`SAME_DATA(u_buffer.g_array.mem_q[slot]));
      end
      same_credits : assert (`SAME(credits_out_q) && `SAME(words_taken_q) && `SAME(wb_eng_credit));
      same_fence : assert (`SAME(fence_valid_q) && `SAME(fence_tag_q) && `SAME(fence_seq_q) &&
          `SAME(fence_closed_q) && `SAME(fence_open_q) && `SAME(reported_q) && `SAME(target_q) &&
          `SAME(err_first_q) && `SAME(err_rest_q) && `SAME(first_line_q) &&
          `SAME(close_pending_q));
    end
  end
`endif

endmodule

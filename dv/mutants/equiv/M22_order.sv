module m22_order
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
    input logic        [1:0]                   bresp
);

  localparam int unsigned CREDIT_W = $clog2(WB_CREDITS + 1);
  localparam int unsigned AWQ_DEPTH = 64;
  localparam int unsigned AWQ_PTR_W = 6;
  localparam int unsigned BQ_DEPTH = 20;
  localparam int unsigned BQ_PTR_W = 5;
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

  logic started_q = 1'b0;
  logic between_q;
  logic [CREDIT_W-1:0] credits_q;
  logic taken_end_q;
  logic rst_n;
  logic credit;
  logic frame_end;
  egb_snap_t [1:0] eng_snap;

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
      credits_q <= credits_q - CREDIT_W'(eng_wb_valid) + CREDIT_W'(credit);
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
  ) u_writeback (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_wb_valid       (eng_wb_valid),
      .eng_wb_rec         (eng_wb_rec),
      .wb_eng_credit      (credit),
      .eng_snap           (eng_snap),
      .wb_fetch_fence     (),
      .wb_fc_line_valid   (),
      .wb_fc_line         (),
      .wb_fc_closed       (),
      .wb_regs_write_error(),
      .m_axi_model_awvalid(),
      .m_axi_model_awready(awready),
      .m_axi_model_awid   (),
      .m_axi_model_awaddr (),
      .m_axi_model_awlen  (),
      .m_axi_model_awsize (),
      .m_axi_model_awburst(),
      .m_axi_model_awlock (),
      .m_axi_model_awcache(),
      .m_axi_model_awprot (),
      .m_axi_model_awqos  (),
      .m_axi_model_wvalid (),
      .m_axi_model_wready (wready),
      .m_axi_model_wdata  (),
      .m_axi_model_wstrb  (),
      .m_axi_model_wlast  (),
      .m_axi_model_bvalid (bvalid),
      .m_axi_model_bready (),
      .m_axi_model_bid    ('0),
      .m_axi_model_bresp  (bresp)
  );

  // Frame end flag of the last entry that the response side took. It starts
  // set because the first entry always starts a frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_end_q <= 1'b1;
    end else if (u_writeback.resp_take) begin
      taken_end_q <= u_writeback.bq_head.frame_end;
    end
  end

  // a response after a frame end starts a new frame
  always_comb begin
    if (rst_n) begin
      new_frame_after_end :
      assert (!(u_writeback.resp_take && taken_end_q) || u_writeback.resp_new_frame);
    end
  end

`ifdef COVER
  // a response after a frame end, and one that reads the held error
  always_comb begin
    if (rst_n) begin
      end_then_frame : cover (u_writeback.resp_take && taken_end_q && u_writeback.fence_valid_q);
      error_read :
      cover (u_writeback.resp_take && !u_writeback.resp_new_frame && u_writeback.resp_pending_err);
    end
  end
`endif

`ifndef BOUNDED
  // queue views
  burst_desc_t [AWQ_DEPTH-1:0] awq;
  bdesc_t [BQ_DEPTH-1:0] bq;
  logic [AWQ_PTR_W-1:0] awq_rd;
  logic [AWQ_PTR_W-1:0] awq_wr;
  logic [AWQ_PTR_W:0] awq_count;
  logic [BQ_PTR_W-1:0] bq_rd;
  logic [BQ_PTR_W-1:0] bq_wr;
  logic [BQ_PTR_W:0] bq_count;
  logic [AWQ_DEPTH-1:0][AWQ_PTR_W-1:0] awq_pos;
  logic [BQ_DEPTH-1:0][BQ_PTR_W:0] bq_pos;
  burst_desc_t awq_oldest;
  burst_desc_t awq_newest;
  bdesc_t bq_oldest;
  bdesc_t bq_newest;
  logic beat_occupied;
  logic beat_end;

  assign awq_rd = u_writeback.u_aw_queue.rd_ptr_q;
  assign awq_wr = u_writeback.u_aw_queue.wr_ptr_q;
  assign awq_count = u_writeback.u_aw_queue.count_q;
  assign bq_rd = u_writeback.u_b_queue.rd_ptr_q;
  assign bq_wr = u_writeback.u_b_queue.wr_ptr_q;
  assign bq_count = u_writeback.u_b_queue.count_q;
  assign beat_occupied = u_writeback.beat_valid_q || u_writeback.beat_end_only_q;
  assign beat_end = u_writeback.beat_end_q || u_writeback.beat_end_only_q;

  always_comb begin
    for (int slot = 0; slot < AWQ_DEPTH; slot++) begin
      awq[slot] = u_writeback.u_aw_queue.mem_q[slot];
      awq_pos[slot] = AWQ_PTR_W'(slot) - awq_rd;
    end
    for (int slot = 0; slot < BQ_DEPTH; slot++) begin
      bq[slot] = u_writeback.u_b_queue.mem_q[slot];
      bq_pos[slot] = (BQ_PTR_W'(slot) >= bq_rd) ? (BQ_PTR_W + 1)'(BQ_PTR_W'(slot) - bq_rd) :
          (BQ_PTR_W + 1)'(slot + BQ_DEPTH) - (BQ_PTR_W + 1)'(bq_rd);
    end
    awq_oldest = awq[awq_rd];
    awq_newest = awq[awq_wr-1'b1];
    bq_oldest  = bq[bq_rd];
    bq_newest  = bq[(bq_wr=='0)?BQ_PTR_W'(BQ_DEPTH-1) : bq_wr-1'b1];
  end

  // Entries pass from the beat stage through the burst queue and the response
  // queue to the response side in order. Seen in that order, an entry has
  // another tag than the one before it exactly when the one before ends a
  // frame. The frame being received continues the newest entry in the same way.
  logic before_awq_end;
  logic before_awq_tag;
  logic before_beat_end;
  logic before_beat_tag;
  logic before_frame_end;
  logic before_frame_tag;

  always_comb begin
    before_awq_end   = (bq_count != '0) ? bq_newest.frame_end : taken_end_q;
    before_awq_tag   = (bq_count != '0) ? bq_newest.tag : u_writeback.fence_tag_q;
    before_beat_end  = (awq_count != '0) ? awq_newest.frame_end : before_awq_end;
    before_beat_tag  = (awq_count != '0) ? awq_newest.tag : before_awq_tag;
    before_frame_end = beat_occupied ? beat_end : before_beat_end;
    before_frame_tag = beat_occupied ? u_writeback.beat_tag_q : before_beat_tag;
  end

  always_comb begin
    if (rst_n) begin
      // queue pointers
      awq_pointers :
      assert ((awq_count <= (AWQ_PTR_W + 1)'(AWQ_DEPTH)) &&
          (awq_wr == awq_rd + AWQ_PTR_W'(awq_count)));
      bq_pointers :
      assert ((bq_count <= (BQ_PTR_W + 1)'(BQ_DEPTH)) &&
          (bq_rd < BQ_PTR_W'(BQ_DEPTH)) && (bq_wr < BQ_PTR_W'(BQ_DEPTH)) &&
          (bq_wr == ((32'(bq_rd) + 32'(bq_count) >= BQ_DEPTH) ?
          BQ_PTR_W'(32'(bq_rd) + 32'(bq_count) - BQ_DEPTH) : BQ_PTR_W'(32'(bq_rd) + 32'(bq_count)))));

      // credits and the reserved burst queue entries
      engine_credits : assert (32'(credits_q) + 32'(credit) == 32'(u_writeback.credits_out_q));
      entries_reserved :
      assert (32'(awq_count) + 32'(beat_occupied) + 32'(u_writeback.credits_out_q) <= AWQ_DEPTH);
      engine_framing : assert (between_q == !u_writeback.frame_open_q);
      beat_one_kind : assert (!(u_writeback.beat_valid_q && u_writeback.beat_end_only_q));

      // response side
      fence_unset : assert (u_writeback.fence_valid_q || (taken_end_q && !u_writeback.fence_tag_q));

      // tag order
      bq_after_fence :
      assert (!(bq_count != '0) || ((bq_oldest.tag != u_writeback.fence_tag_q) == taken_end_q));
      awq_after_bq :
      assert (!(awq_count != '0) || ((awq_oldest.tag != before_awq_tag) == before_awq_end));
      beat_after_awq :
      assert (!beat_occupied || ((u_writeback.beat_tag_q != before_beat_tag) == before_beat_end));
      frame_after_beat :
      assert (before_frame_end ? (u_writeback.frame_open_q ?
          (u_writeback.frame_tag_q != before_frame_tag) : (u_writeback.frame_tag_q == before_frame_tag)) :
          (u_writeback.frame_open_q && (u_writeback.frame_tag_q == before_frame_tag)));
    end
  end

  // Tag order inside the queues. The next slot is found by a modulo, because a
  // size cast of the signed slot number gives a negative index from 32 on, and
  // an index out of range reads an unknown entry.
  for (genvar slot = 0; slot < AWQ_DEPTH; slot++) begin : g_awq_order
    always_comb begin
      if (rst_n) begin
        awq_next :
        assert (!(7'(awq_pos[slot]) + 7'd1 < awq_count) ||
            ((awq[(slot+1)%AWQ_DEPTH].tag != awq[slot].tag) == awq[slot].frame_end));
      end
    end
  end

  for (genvar slot = 0; slot < BQ_DEPTH; slot++) begin : g_bq_order
    always_comb begin
      if (rst_n) begin
        bq_next :
        assert (!(bq_pos[slot] + 1'b1 < bq_count) ||
            ((bq[(slot+1)%BQ_DEPTH].tag != bq[slot].tag) == bq[slot].frame_end));
      end
    end
  end
`endif

endmodule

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
  localparam int unsigned BQ_DEPTH = 20;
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

  // Outputs, payloads while their valid is high. With DATA_BITS, bits 0 and
  // REC_W stand for the data path, which treats every bit alike and which no
  // control register reads, because the full width makes the solver far slower.
  logic data_same;

`ifdef DATA_BITS
  assign data_same = (gold.wdata[0] == gate.wdata[0]) && (gold.wdata[REC_W] == gate.wdata[REC_W]);
`else
  assign data_same = (gold.wdata == gate.wdata);
`endif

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
      w_same : assert (!gold.wvalid || (data_same && gold.wstrb == gate.wstrb && gold.wlast == gate.wlast));
    end
  end

`ifndef BOUNDED
`define SAME(name) (u_gold.name == u_gate.name)
`ifdef DATA_BITS
`define SAME_DATA(name) ((u_gold.name[0] == u_gate.name[0]) && (u_gold.name[REC_W] == u_gate.name[REC_W]))
`define SAME_REC(name) (u_gold.name[0] == u_gate.name[0])
`define SAME_WOUT(name) (`SAME_DATA(name) && (u_gold.name[MODEL_DATA_W+:2] == u_gate.name[MODEL_DATA_W+:2]))
`else
`define SAME_DATA(name) `SAME(name)
`define SAME_REC(name) `SAME(name)
`define SAME_WOUT(name) `SAME(name)
`endif

  // Lockstep. The copies differ only in the tail flag that an even record
  // writes into the beat stage. That flag reaches a burst only when the record
  // ends its frame, so only bursts with frame_end set carry a different tail,
  // and only the error that such a burst's response leaves in pending_err_q
  // differs. The response after a frame end starts a new frame, which is
  // assumed here on the design and proved by the order task, and a new frame
  // neither reads nor keeps that error. Every other register is equal.
  logic taken_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_end_q <= 1'b1;
    end else if (u_gold.resp_take) begin
      taken_end_q <= u_gold.bq_head.frame_end;
    end
  end

  always_comb begin
    if (rst_n) begin
      new_frame_after_end : assume (!(u_gold.resp_take && taken_end_q) || u_gold.resp_new_frame);
    end
  end

  // registers without a reset power up unknown, but alike in both copies
  always_comb begin
    if (!started_q) begin
      assume (`SAME(rec_slot_q) && `SAME_REC(half_rec_q) && `SAME(half_lines_q) && `SAME(half_eol_q));
      assume (`SAME_DATA(beat_data_q) && `SAME(beat_half_q) && `SAME(beat_addr_q) && `SAME(beat_lines_q) &&
          `SAME(beat_tail_q) && `SAME(beat_end_q) && `SAME(beat_tag_q) && `SAME(beat_seq_q));
      assume (`SAME(build_addr_q) && `SAME(build_len_q) && `SAME(build_lines_q) && `SAME(build_tail_q));
      assume (`SAME_DATA(u_buffer.rdata));
    end
  end

  always_comb begin
    if (started_q) begin
      tail_beat : assert (`SAME(beat_tail_q) || !u_gold.beat_valid_q || u_gold.beat_end_q);
      tail_pending : assert (`SAME(pending_err_q) || taken_end_q);
      same_intake : assert (`SAME(frame_open_q) && `SAME(frame_tag_q) && `SAME(frame_seq_q) &&
          `SAME(half_valid_q) && `SAME(rec_slot_q) && `SAME_REC(half_rec_q) && `SAME(half_lines_q) &&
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
      same_buffer : assert (`SAME(wr_ptr_q) && `SAME(rd_ptr_q) && `SAME(words_q) &&
          `SAME(read_beat_q) && `SAME(ram_read_q) && `SAME(ram_read_last_q) &&
          `SAME(ram_read_half_q) && `SAME_DATA(u_buffer.rdata));
      same_credits : assert (`SAME(credits_out_q) && `SAME(words_taken_q) && `SAME(wb_eng_credit));
      same_fence : assert (`SAME(fence_valid_q) && `SAME(fence_tag_q) && `SAME(fence_seq_q) &&
          `SAME(fence_closed_q) && `SAME(fence_open_q) && `SAME(reported_q) && `SAME(target_q) &&
          `SAME(err_first_q) && `SAME(err_rest_q) && `SAME(first_line_q) &&
          `SAME(close_pending_q));
    end
  end

  // Memories, slot by slot. A tail flag may differ only in an entry that ends
  // its frame. Every slot is covered, not only the queued ones, because an
  // entry is written before it counts.
  for (genvar slot = 0; slot < AWQ_DEPTH; slot++) begin : g_awq_slot
    burst_desc_t gold_entry;
    burst_desc_t gate_entry;

    assign gold_entry = u_gold.u_aw_queue.mem_q[slot];
    assign gate_entry = u_gate.u_aw_queue.mem_q[slot];

    always_comb begin
      if (!started_q) begin
        awq_start : assume (gold_entry == gate_entry);
      end else begin
        awq_entry : assert ((gold_entry.tail == gate_entry.tail || gold_entry.frame_end) &&
            ({gold_entry.marker, gold_entry.beat_addr, gold_entry.len, gold_entry.half, gold_entry.lines,
              gold_entry.frame_end, gold_entry.tag, gold_entry.seq} ==
             {gate_entry.marker, gate_entry.beat_addr, gate_entry.len, gate_entry.half, gate_entry.lines,
              gate_entry.frame_end, gate_entry.tag, gate_entry.seq}));
      end
    end
  end

  for (genvar slot = 0; slot < BQ_DEPTH; slot++) begin : g_bq_slot
    bdesc_t gold_entry;
    bdesc_t gate_entry;

    assign gold_entry = u_gold.u_b_queue.mem_q[slot];
    assign gate_entry = u_gate.u_b_queue.mem_q[slot];

    always_comb begin
      if (!started_q) begin
        bq_start : assume (gold_entry == gate_entry);
      end else begin
        bq_entry : assert ((gold_entry.tail == gate_entry.tail || gold_entry.frame_end) &&
            ({gold_entry.marker, gold_entry.lines, gold_entry.frame_end, gold_entry.tag, gold_entry.seq} ==
             {gate_entry.marker, gate_entry.lines, gate_entry.frame_end, gate_entry.tag, gate_entry.seq}));
      end
    end
  end

  for (genvar slot = 0; slot < 16; slot++) begin : g_wq_slot
    always_comb begin
      if (!started_q) begin
        wq_start : assume (`SAME(u_w_queue.mem_q[slot]));
      end else begin
        wq_entry : assert (`SAME(u_w_queue.mem_q[slot]));
      end
    end
  end

  for (genvar slot = 0; slot < 3; slot++) begin : g_wout_slot
    always_comb begin
      if (!started_q) begin
        wout_start : assume (`SAME_WOUT(u_w_out.mem_q[slot]));
      end else begin
        wout_entry : assert (`SAME_WOUT(u_w_out.mem_q[slot]));
      end
    end
  end

  for (genvar slot = 0; slot < BUF_WORDS; slot++) begin : g_buffer_slot
    always_comb begin
      if (!started_q) begin
        buffer_start : assume (`SAME_DATA(u_buffer.g_array.mem_q[slot]));
      end else begin
        buffer_entry : assert (`SAME_DATA(u_buffer.g_array.mem_q[slot]));
      end
    end
  end
`endif

endmodule

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_writeback_chk
  import egb_pkg::*;
#(
    parameter int unsigned WB_CREDITS = 64,
    parameter int unsigned BUF_WORDS  = 64,
    parameter int unsigned AWQ_DEPTH  = 64,
    parameter int unsigned WRITES_MAX = 16,
    parameter int unsigned WRITES_W   = 5,
    parameter int unsigned CREDIT_W   = 7
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  eng_wb_valid,
    input egb_wb_rec_t                           eng_wb_rec,
    input egb_snap_t      [                 1:0] eng_snap,
    input logic                                  wb_eng_credit,
    input logic                                  awq_push,
    input logic                                  awq_push_ready,
    input logic                                  aw_fire,
    input logic                                  aw_tag,
    input logic           [                 6:0] words_q,
    input logic           [                 6:0] words_taken_q,
    input logic           [        CREDIT_W-1:0] credits_out_q,
    input logic           [                 6:0] awq_count,
    input logic                                  beat_valid_q,
    input logic                                  beat_end_only_q,
    input logic           [        WRITES_W-1:0] writes_q,
    input logic                                  m_axi_model_awvalid,
    input logic                                  m_axi_model_awready,
    input logic           [    MODEL_ADDR_W-1:0] m_axi_model_awaddr,
    input logic           [                 7:0] m_axi_model_awlen,
    input logic           [      MODEL_ID_W-1:0] m_axi_model_awid,
    input logic           [                 2:0] m_axi_model_awsize,
    input logic           [                 1:0] m_axi_model_awburst,
    input logic                                  m_axi_model_awlock,
    input logic           [                 3:0] m_axi_model_awcache,
    input logic           [                 2:0] m_axi_model_awprot,
    input logic           [                 3:0] m_axi_model_awqos,
    input logic                                  m_axi_model_wvalid,
    input logic                                  m_axi_model_wready,
    input logic           [    MODEL_DATA_W-1:0] m_axi_model_wdata,
    input logic           [MODEL_BEAT_BYTES-1:0] m_axi_model_wstrb,
    input logic                                  m_axi_model_wlast,
    input logic                                  m_axi_model_bvalid,
    input logic                                  m_axi_model_bready,
    input logic           [                 1:0] m_axi_model_bresp,
    input egb_fence_t                            wb_fetch_fence,
    input logic                                  wb_fc_line_valid,
    input logic                                  wb_fc_closed,
    input egb_line_done_t                        wb_fc_line,
    input logic                                  wb_regs_write_error
);

  localparam int unsigned HALF_BYTES = MODEL_BEAT_BYTES / 2;
  localparam int unsigned RING = 16;
  localparam int unsigned SLOT_W = $clog2(RING);
  localparam int unsigned QUEUE = 32;

  int held_q;
  int aw_bursts_q;
  int w_bursts_q;
  logic [MODEL_ADDR_W-1:0] last_end_q;
  logic last_valid_q;
  logic last_tag_q;

  // records and markers held against the engine's credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 0;
      aw_bursts_q  <= 0;
      w_bursts_q   <= 0;
      last_valid_q <= 1'b0;
    end else begin
      held_q <= held_q + int'(eng_wb_valid) - int'(wb_eng_credit);
      aw_bursts_q <= aw_bursts_q + int'(aw_fire);
      w_bursts_q <= w_bursts_q + int'(m_axi_model_wvalid && m_axi_model_wready && m_axi_model_wlast);
      if (aw_fire) begin
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      last_tag_q <= aw_tag;
      last_end_q <= m_axi_model_awaddr + MODEL_ADDR_W'({m_axi_model_awlen + 8'd1, 6'd0});
    end
  end

  // credits and buffer
  assert property (@(posedge clk) disable iff (!rst_n) held_q >= 0 && held_q <= int'(WB_CREDITS))
  else $error("writeback credits out of range");

  assert property (@(posedge clk) disable iff (!rst_n) words_q <= 7'(BUF_WORDS))
  else $error("writeback buffer overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) awq_push |-> awq_push_ready)
  else $error("burst queue overflow");

  // each credit out reserves a buffer word and a burst queue entry
  assert property (@(posedge clk) (WB_CREDITS <= BUF_WORDS) && (WB_CREDITS <= AWQ_DEPTH))
  else $error("more credits than buffer words or burst queue entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(credits_out_q) == int'(WB_CREDITS) - held_q + int'(wb_eng_credit))
  else $error("credits out differ from the credits the engine holds and spends");

  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(words_q) <= int'(words_taken_q)) &&
      (int'(words_taken_q) + int'(credits_out_q) <= int'(BUF_WORDS)))
  else $error("buffer words taken and reserved exceed the buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(awq_count) + int'(beat_valid_q || beat_end_only_q) + int'(credits_out_q)
      <= int'(AWQ_DEPTH))
  else $error("burst queue entries taken and reserved exceed the queue");

  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  logic [MODEL_ADDR_W-1:0] awaddr_q;
  logic [7:0] awlen_q;
  logic [MODEL_DATA_W-1:0] wdata_q;
  logic [MODEL_BEAT_BYTES-1:0] wstrb_q;
  logic wlast_q;
  logic [COORD_W-1:0] report_line_q;

  always_ff @(posedge clk) begin
    awaddr_q <= m_axi_model_awaddr;
    awlen_q <= m_axi_model_awlen;
    wdata_q <= m_axi_model_wdata;
    wstrb_q <= m_axi_model_wstrb;
    wlast_q <= m_axi_model_wlast;
    report_line_q <= wb_fc_line.line;
  end

  // address channel rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid && !m_axi_model_awready |=> m_axi_model_awvalid &&
      (m_axi_model_awaddr == awaddr_q) && (m_axi_model_awlen == awlen_q))
  else $error("AW changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid |-> (m_axi_model_awlen < 8'(BURST_MAX_BEATS)) &&
      (m_axi_model_awaddr[5:0] == 6'd0) &&
      ((13'(m_axi_model_awaddr[11:0]) + 13'((int'(m_axi_model_awlen) + 1) * MODEL_BEAT_BYTES)) <= 13'(BOUNDARY_BYTES)))
  else $error("write burst too long, misaligned or crossing 4 KB");

  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && last_valid_q && (aw_tag == last_tag_q) |-> m_axi_model_awaddr == last_end_q)
  else $error("write burst out of address order");

  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= WRITES_W'(WRITES_MAX))
  else $error("too many write bursts outstanding");

  // data channel rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid && !m_axi_model_wready |=> m_axi_model_wvalid &&
      (m_axi_model_wdata == wdata_q) && (m_axi_model_wstrb == wstrb_q) &&
      (m_axi_model_wlast == wlast_q))
  else $error("W changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid |-> (m_axi_model_wstrb == '1) ||
      (m_axi_model_wlast && (m_axi_model_wstrb == {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}})))
  else $error("partial strobe other than the low half of a last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid |-> w_bursts_q < aw_bursts_q)
  else $error("W beat ahead of its AW");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_bvalid |-> writes_q != '0)
  else $error("B response with no write outstanding");

  // fence
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fetch_fence.closed |-> !wb_fetch_fence.open)
  else $error("fence frame both open and closed");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid |=> wb_fetch_fence.lines_done == report_line_q + 1'b1)
  else $error("line report out of step with the fence");

  // reference frames, by frame number modulo the ring
  logic in_rec;
  logic in_marker;
  logic [MODEL_ADDR_W-1:0] ref_base_q[RING];
  logic [FRAME_SEQ_W-1:0] ref_seq_q[RING];
  int unsigned ref_pairs_q[RING];
  int unsigned ref_lines_q[RING];
  int unsigned ref_recs_q[RING];
  logic [RING-1:0] ref_ended_q;
  int unsigned intake_id_q;
  logic [SLOT_W-1:0] intake_slot;
  int unsigned aw_id_q;
  logic [SLOT_W-1:0] aw_slot;
  int unsigned aw_next_q;
  int unsigned aw_ready_beats;
  int unsigned aw_total_beats;
  int unsigned aw_beats;
  logic aw_frame_done;
  logic aw_ends_frame;
  logic [MODEL_ADDR_W-1:0] want_awaddr;
  int unsigned want_len;
  logic want_short_ok;
  logic aw_accept;
  logic w_fire;
  logic b_fire;

  assign in_rec = eng_wb_valid && !eng_wb_rec.cut;
  assign in_marker = eng_wb_valid && eng_wb_rec.cut;
  assign aw_accept = m_axi_model_awvalid && m_axi_model_awready;
  assign w_fire = m_axi_model_wvalid && m_axi_model_wready;
  assign b_fire = m_axi_model_bvalid && m_axi_model_bready;
  assign intake_slot = SLOT_W'(intake_id_q - 1);
  assign aw_slot = SLOT_W'(aw_id_q);
  assign aw_beats = int'(m_axi_model_awlen) + 1;

  // whole beats so far, or every beat once the frame ended
  assign aw_ready_beats = ref_ended_q[aw_slot] ? ((ref_recs_q[aw_slot] + 1) >> 1) :
      (ref_recs_q[aw_slot] >> 1);
  assign aw_total_beats = (ref_recs_q[aw_slot] + 1) >> 1;
  assign aw_frame_done = (aw_id_q != intake_id_q) && ref_ended_q[aw_slot] &&
      (aw_next_q == aw_total_beats);
  assign aw_ends_frame = ref_ended_q[aw_slot] && (aw_next_q + aw_beats == aw_total_beats);

  // a burst ends early only where its frame ended
  always_comb begin
    want_awaddr = ref_base_q[aw_slot] + MODEL_ADDR_W'({aw_next_q, 6'd0});
    want_len = 64 - int'(want_awaddr[11:6]);
    if (want_len > BURST_MAX_BEATS) begin
      want_len = BURST_MAX_BEATS;
    end
    want_short_ok = aw_ends_frame && (aw_beats <= want_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_id_q <= 0;
      aw_id_q <= 0;
      aw_next_q <= 0;
      ref_ended_q <= '0;
    end else begin
      if (in_rec && eng_wb_rec.sof) begin
        intake_id_q <= intake_id_q + 1;
        ref_ended_q[SLOT_W'(intake_id_q)] <= eng_wb_rec.eof;
      end else if (in_marker || (in_rec && eng_wb_rec.eof)) begin
        ref_ended_q[intake_slot] <= 1'b1;
      end
      if (aw_accept && aw_ends_frame) begin
        aw_id_q   <= aw_id_q + 1;
        aw_next_q <= 0;
      end else if (aw_accept) begin
        aw_next_q <= aw_next_q + aw_beats;
      end else if (aw_frame_done) begin
        aw_id_q   <= aw_id_q + 1;
        aw_next_q <= 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_rec && eng_wb_rec.sof) begin
      ref_base_q[SLOT_W'(intake_id_q)] <= {
        eng_snap[eng_wb_rec.parity].cfg.model_base[MODEL_ADDR_W-1:6], 6'd0
      };
      ref_seq_q[SLOT_W'(intake_id_q)] <= eng_snap[eng_wb_rec.parity].seq;
      ref_pairs_q[SLOT_W'(intake_id_q)] <= int'(eng_snap[eng_wb_rec.parity].cfg.width[COORD_W-1:1]);
      ref_lines_q[SLOT_W'(intake_id_q)] <= int'(eng_snap[eng_wb_rec.parity].cfg.height);
      ref_recs_q[SLOT_W'(intake_id_q)] <= 1;
    end else if (in_rec) begin
      ref_recs_q[intake_slot] <= ref_recs_q[intake_slot] + 1;
    end
  end

  // accepted bursts, for W and B
  logic [3:0] burst_len_q[QUEUE];
  logic [QUEUE-1:0] burst_half_q;
  int unsigned burst_id_q[QUEUE];
  int unsigned aw_ptr_q;
  int unsigned w_ptr_q;
  int unsigned b_ptr_q;
  int unsigned writes_open_q;
  logic [3:0] w_beat_q;

  always_ff @(posedge clk) begin
    if (aw_accept) begin
      burst_len_q[aw_ptr_q%QUEUE]  <= m_axi_model_awlen[3:0];
      burst_half_q[aw_ptr_q%QUEUE] <= aw_ends_frame && ref_recs_q[aw_slot][0];
      burst_id_q[aw_ptr_q%QUEUE]   <= aw_id_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= 0;
      w_ptr_q <= 0;
      b_ptr_q <= 0;
      writes_open_q <= 0;
      w_beat_q <= '0;
    end else begin
      aw_ptr_q <= aw_ptr_q + int'(aw_accept);
      writes_open_q <= writes_open_q + int'(aw_accept) - int'(b_fire);
      if (w_fire) begin
        w_ptr_q  <= w_ptr_q + int'(m_axi_model_wlast);
        w_beat_q <= m_axi_model_wlast ? '0 : w_beat_q + 1'b1;
      end
      b_ptr_q <= b_ptr_q + int'(b_fire);
    end
  end

  // acknowledged records of the frame of the last response
  logic fence_valid_q;
  int unsigned fence_id_q;
  logic [SLOT_W-1:0] fence_slot;
  int unsigned acked_beats_q;
  int unsigned acked_recs;
  int unsigned report_next_q;
  int unsigned report_id_q;

  assign fence_slot = SLOT_W'(fence_id_q);
  assign acked_recs = ((acked_beats_q * 2) > ref_recs_q[fence_slot]) ? ref_recs_q[fence_slot] :
      (acked_beats_q * 2);

  // failed writes of the line that holds the last acknowledged record
  int unsigned b_id;
  logic [SLOT_W-1:0] b_slot;
  logic b_same;
  int unsigned b_old_beats;
  int unsigned b_new_recs;
  int unsigned b_last_line;
  logic tail_err_q;

  assign b_id = burst_id_q[b_ptr_q%QUEUE];
  assign b_slot = SLOT_W'(b_id);
  assign b_same = fence_valid_q && (b_id == fence_id_q);
  assign b_old_beats = b_same ? acked_beats_q : 0;

  always_comb begin
    b_new_recs = (b_old_beats + int'(burst_len_q[b_ptr_q%QUEUE]) + 1) * 2;
    if (b_new_recs > ref_recs_q[b_slot]) begin
      b_new_recs = ref_recs_q[b_slot];
    end
    b_last_line = (ref_pairs_q[b_slot] == 0) ? 0 : (b_new_recs - 1) / ref_pairs_q[b_slot];
  end

  // the line in which the fence frame was cut, once every write of the frame is acknowledged
  int unsigned cut_line;
  logic cut_failed;

  always_comb begin
    cut_line = 0;
    cut_failed = 1'b0;
    if (fence_valid_q && (ref_pairs_q[fence_slot] != 0)) begin
      cut_line = ref_recs_q[fence_slot] / ref_pairs_q[fence_slot];
      cut_failed = tail_err_q && ref_ended_q[fence_slot] &&
          (acked_beats_q == ((ref_recs_q[fence_slot] + 1) >> 1)) &&
          ((ref_recs_q[fence_slot] % ref_pairs_q[fence_slot]) != 0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q <= 1'b0;
      fence_id_q <= 0;
      acked_beats_q <= 0;
      report_next_q <= 0;
      report_id_q <= 0;
      tail_err_q <= 1'b0;
    end else begin
      if (b_fire) begin
        tail_err_q <= m_axi_model_bresp[1] || (b_same && tail_err_q &&
            (b_old_beats * 2 > b_last_line * ref_pairs_q[b_slot]));
        fence_valid_q <= 1'b1;
        fence_id_q <= burst_id_q[b_ptr_q%QUEUE];
        acked_beats_q <= ((fence_valid_q && (burst_id_q[b_ptr_q%QUEUE] == fence_id_q)) ?
            acked_beats_q : 0) + int'(burst_len_q[b_ptr_q%QUEUE]) + 1;
      end
      if (wb_fc_line_valid) begin
        report_next_q <= int'(wb_fc_line.line) + 1;
        report_id_q   <= fence_id_q;
      end
    end
  end

  // bursts against the reference frames
  assert property (@(posedge clk) disable iff (!rst_n)
      in_rec && eng_wb_rec.sof |-> (intake_id_q - aw_id_q < RING - 1) &&
      (intake_id_q - fence_id_q < RING - 1))
  else $error("more frames in the writeback than the reference ring holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid |-> (aw_id_q != intake_id_q) && (m_axi_model_awaddr == want_awaddr))
  else $error("write burst not at the next address of its frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid |-> (aw_beats == want_len) || want_short_ok)
  else $error("write burst split other than at 16 beats, a 4 KB page or the frame end");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid |-> aw_next_q + aw_beats <= aw_ready_beats)
  else $error("write burst covers records not yet received");

  assert property (@(posedge clk) disable iff (!rst_n) writes_open_q <= WRITES_MAX)
  else $error("more than 16 writes outstanding on AW and B");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid |-> m_axi_model_wlast == (w_beat_q == burst_len_q[w_ptr_q%QUEUE]))
  else $error("wlast not on the last beat of its burst");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid |-> m_axi_model_wstrb == ((m_axi_model_wlast && burst_half_q[w_ptr_q%QUEUE]) ?
      {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}} : '1))
  else $error("wstrb other than the low half on the last beat of an odd frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_model_awid == MODEL_AWID) && (m_axi_model_awsize == 3'd6) &&
      (m_axi_model_awburst == 2'b01) && !m_axi_model_awlock && (m_axi_model_awcache == 4'b0011) &&
      (m_axi_model_awprot == 3'b000) && (m_axi_model_awqos == 4'd0))
  else $error("fixed AW attribute changed");

  // fence and line reports against the acknowledged records
  assert property (@(posedge clk) disable iff (!rst_n)
      !fence_valid_q |-> (wb_fetch_fence.seq == '0) && wb_fetch_fence.closed &&
      (wb_fetch_fence.lines_done == '0))
  else $error("fence left its reset value before a response");

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid_q |-> wb_fetch_fence.seq == ref_seq_q[fence_slot])
  else $error("fence shows a frame other than that of the last response");

  // a cut line with a failed write counts once every write of its frame is acknowledged
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid_q |-> (int'(wb_fetch_fence.lines_done) * ref_pairs_q[fence_slot] <= acked_recs) ||
      (cut_failed && (int'(wb_fetch_fence.lines_done) == cut_line + 1)))
  else $error("fence counts a line not wholly acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid_q && wb_fetch_fence.closed |-> ref_ended_q[fence_slot] &&
      (acked_beats_q == ((ref_recs_q[fence_slot] + 1) >> 1)))
  else $error("fence closed before its frame ended and was acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid_q |-> wb_fetch_fence.open == !wb_fetch_fence.closed)
  else $error("fence open flag not the inverse of closed");

  // fence steps, checked against the clock before
  logic fence_last_valid_q;
  egb_fence_t fence_last_q;
  logic fence_frame_last_q;
  int unsigned fence_id_last_q;
  logic b_fire_last_q;
  logic b_error_last_q;
  logic fence_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_last_valid_q <= 1'b0;
    end else begin
      fence_last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    fence_last_q <= wb_fetch_fence;
    fence_frame_last_q <= fence_valid_q;
    fence_id_last_q <= fence_id_q;
    b_fire_last_q <= b_fire;
    b_error_last_q <= b_fire && m_axi_model_bresp[1];
  end

  assign fence_move = fence_last_valid_q && fence_last_q.closed && !wb_fetch_fence.closed;

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_move |-> b_fire_last_q && (wb_fetch_fence.lines_done == '0) &&
      (!fence_frame_last_q || (fence_id_q == fence_id_last_q + 1)))
  else $error("fence moved other than to the next frame at its first response");

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_last_valid_q && !fence_move |-> (wb_fetch_fence.seq == fence_last_q.seq) &&
      (fence_id_q == fence_id_last_q) && (!fence_last_q.closed || (wb_fetch_fence.closed &&
      (wb_fetch_fence.lines_done == fence_last_q.lines_done))) &&
      ((wb_fetch_fence.lines_done == fence_last_q.lines_done) ||
      (wb_fetch_fence.lines_done == fence_last_q.lines_done + 1'b1)))
  else $error("fence changed its frame, reopened or counted back between responses");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_closed |-> !wb_fetch_fence.closed ##1 wb_fetch_fence.closed)
  else $error("closure pulse while the fence was closed, or without closing it");

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_last_valid_q && wb_fetch_fence.closed && !fence_last_q.closed |-> $past(
      wb_fc_closed
  ))
  else $error("fence closed without a closure pulse");

  assert property (@(posedge clk) disable iff (!rst_n)
      fence_valid_q |-> int'(wb_fetch_fence.lines_done) <= ref_lines_q[fence_slot])
  else $error("fence counts more lines than its frame holds");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid |-> fence_valid_q && (wb_fc_line.seq == ref_seq_q[fence_slot]) &&
      (((int'(wb_fc_line.line) + 1) * ref_pairs_q[fence_slot] <= acked_recs) ||
      (cut_failed && (int'(wb_fc_line.line) == cut_line) && wb_fc_line.error)))
  else $error("line reported before its records were acknowledged");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_closed && cut_failed |-> int'(wb_fetch_fence.lines_done) == cut_line + 1)
  else $error("cut line with a failed write not reported by the closure");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid |-> int'(wb_fc_line.line) == ((report_id_q == fence_id_q) ? report_next_q : 0))
  else $error("line reports out of order");

  // write error pulse
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_regs_write_error == (fence_last_valid_q && b_error_last_q))
  else $error("write error pulse other than in the clock after an error response");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{eng_wb_rec, fence_last_q.open, m_axi_model_bresp[0]};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_writeback egb_writeback_chk #(
    .WB_CREDITS(WB_CREDITS),
    .BUF_WORDS (BUF_WORDS),
    .AWQ_DEPTH (AWQ_DEPTH),
    .WRITES_MAX(WRITES_MAX),
    .WRITES_W  (WRITES_W),
    .CREDIT_W  (CREDIT_W)
) u_writeback_chk (.*);

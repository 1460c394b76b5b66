module writeback_fv
  import egb_pkg::*;
#(
    parameter int unsigned WB_CREDITS = 64,
    parameter int unsigned WB_BUF_WORDS = 64,
    parameter int unsigned WB_WRITES_MAX = 16,
    parameter int unsigned WB_AWQ_DEPTH = 64,
    parameter int unsigned MIN_PAIRS = 3,
    parameter int unsigned MAX_PAIRS = 3,
    parameter int unsigned MIN_LINES = 2,
    parameter int unsigned MAX_LINES = 2,
    parameter int unsigned BASE_W = 14
) (
    input logic                       clk,
    input logic                       send,
    input logic                       send_cut,
    input logic [   MODEL_ADDR_W-1:0] frame_base,
    input logic [    FRAME_SEQ_W-1:0] frame_seq,
    input logic [        COORD_W-1:0] pairs_choice,
    input logic [        COORD_W-1:0] lines_choice,
    input logic                       awready,
    input logic                       wready,
    input logic                       bvalid,
    input logic [                1:0] bresp
);

  localparam int unsigned REC_CNT_W = 16;
  localparam int unsigned RING = 4;
  localparam int unsigned ID_W = 3;
  localparam int unsigned WRITES_MAX = 16;
  localparam int unsigned WQ_W = 5;
  localparam int unsigned OUT_W = 5;

  logic rst_n = 1'b0;
  logic [COORD_W-1:0] pairs_q;
  logic [COORD_W-1:0] lines_q;
  logic eng_valid;
  egb_wb_rec_t eng_rec;
  egb_snap_t [1:0] eng_snap;
  logic wb_credit;
  logic in_frame_q;
  logic parity_q;
  logic [COORD_W-1:0] x_q;
  logic [COORD_W-1:0] y_q;
  logic [7:0] credits_q;
  logic send_rec;
  logic send_marker;
  logic rec_sof;
  logic rec_eol;
  logic rec_eof;
  logic [MODEL_ADDR_W-1:0] snap_base_q;
  logic [FRAME_SEQ_W-1:0] snap_seq_q;
  egb_fence_t fence;
  logic line_valid;
  egb_line_done_t line_done;
  logic closed_pulse;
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
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic [ID_W-1:0] intake_id_q;
  logic [ID_W-1:0] aw_id_q;
  logic [ID_W-1:0] frames_open;
  logic frames_started_q;
  logic [FRAME_SEQ_W-1:0] last_seq_q;
  logic [MODEL_ADDR_W-1:0] frame_base_q[RING];
  logic [FRAME_SEQ_W-1:0] frame_seq_q[RING];
  logic [REC_CNT_W-1:0] frame_recs_q[RING];
  logic [RING-1:0] frame_ended_q;
  logic [1:0] intake_slot;
  logic [1:0] aw_slot;
  logic [REC_CNT_W-1:0] aw_next_q;
  logic [REC_CNT_W-1:0] aw_ready_beats;
  logic [REC_CNT_W-1:0] aw_total_beats;
  logic aw_frame_done;
  logic [MODEL_ADDR_W-1:0] want_awaddr;
  logic [REC_CNT_W-1:0] want_page_beats;
  logic [REC_CNT_W-1:0] want_len;
  logic want_short_ok;
  logic [3:0] burst_len_q[WRITES_MAX];
  logic [WRITES_MAX-1:0] burst_half_q;
  logic [ID_W-1:0] burst_id_q[WRITES_MAX];
  logic [WRITES_MAX-1:0] burst_last_q;
  logic [3:0] aw_ptr_q;
  logic [3:0] w_ptr_q;
  logic [3:0] b_ptr_q;
  logic [OUT_W-1:0] w_owed_q;
  logic [OUT_W-1:0] b_owed_q;
  logic [OUT_W-1:0] writes_q;
  logic [3:0] w_beat_q;
  logic aw_ends_frame;
  logic fence_valid_q;
  logic [ID_W-1:0] fence_id_q;
  logic [REC_CNT_W-1:0] acked_beats_q;
  logic [1:0] fence_slot;
  logic [REC_CNT_W-1:0] acked_recs;
  logic [REC_CNT_W-1:0] done_lines_recs;
  logic [REC_CNT_W-1:0] report_recs;
  logic [COORD_W-1:0] report_next_q;
  logic [ID_W-1:0] report_id_q;
  logic [ID_W-1:0] b_id;
  logic b_same;
  logic [REC_CNT_W-1:0] b_old_beats;
  logic [REC_CNT_W-1:0] b_new_recs;
  logic [REC_CNT_W-1:0] b_line_start;
  logic tail_err_q;
  logic [REC_CNT_W-1:0] last_line_start;
  logic cut_failed;
  logic unused;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // geometry, fixed for the run

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_q <= pairs_choice;
      lines_q <= lines_choice;
    end
  end

  always_comb begin
    assume ((pairs_q >= COORD_W'(MIN_PAIRS)) && (pairs_q <= COORD_W'(MAX_PAIRS)));
    assume ((lines_q >= COORD_W'(MIN_LINES)) && (lines_q <= COORD_W'(MAX_LINES)));
  end

  // engine: records in raster order, a cut marker only inside a frame

  assign send_rec = send && !send_cut;
  assign send_marker = send && send_cut;
  assign rec_sof = !in_frame_q;
  assign rec_eol = (x_q == pairs_q - 1'b1);
  assign rec_eof = rec_eol && (y_q == lines_q - 1'b1);

  always_comb begin
    eng_rec = '0;
    eng_rec.cut = send_cut;
    eng_rec.sof = send_rec && rec_sof;
    eng_rec.eol = send_rec && rec_eol;
    eng_rec.eof = send_rec && rec_eof;
    eng_rec.parity = rec_sof ? !parity_q : parity_q;
    eng_rec.line = y_q;
    eng_snap = '0;
    eng_snap[eng_rec.parity].cfg.model_base = rec_sof ? frame_base : snap_base_q;
    eng_snap[eng_rec.parity].seq = rec_sof ? frame_seq : snap_seq_q;
  end

  assign eng_valid = send;

  always_comb begin
    if (send) begin
      assume (credits_q != '0);
    end
    if (send_marker) begin
      assume (in_frame_q && ((x_q != '0) || (y_q != '0)));
    end
    if (send_rec && rec_sof) begin
      assume (frame_base[MODEL_ADDR_W-1:BASE_W] == '0);
      assume (frames_open < ID_W'(RING - 1));
      assume (!frames_started_q || (frame_seq != last_seq_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      parity_q <= 1'b0;
      x_q <= '0;
      y_q <= '0;
      credits_q <= 8'(WB_CREDITS);
    end else begin
      credits_q <= credits_q - 8'(send) + 8'(wb_credit);
      if (send_marker) begin
        in_frame_q <= 1'b0;
        x_q <= '0;
        y_q <= '0;
      end else if (send_rec) begin
        if (rec_sof) begin
          parity_q <= !parity_q;
        end
        in_frame_q <= !rec_eof;
        x_q <= rec_eol ? '0 : x_q + 1'b1;
        y_q <= rec_eof ? '0 : (rec_eol ? y_q + 1'b1 : y_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_rec && rec_sof) begin
      snap_base_q <= frame_base;
      snap_seq_q <= frame_seq;
    end
  end

  // the unit

  egb_writeback #(
      .WB_CREDITS(WB_CREDITS),
      .BUF_WORDS (WB_BUF_WORDS),
      .WRITES_MAX(WB_WRITES_MAX),
      .AWQ_DEPTH (WB_AWQ_DEPTH)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_wb_valid       (eng_valid),
      .eng_wb_rec         (eng_rec),
      .wb_eng_credit      (wb_credit),
      .eng_snap           (eng_snap),
      .wb_fetch_fence     (fence),
      .wb_fc_line_valid   (line_valid),
      .wb_fc_line         (line_done),
      .wb_fc_closed       (closed_pulse),
      .wb_regs_write_error(write_error),
      .m_axi_model_awvalid(awvalid),
      .m_axi_model_awready(awready),
      .m_axi_model_awid   (awid),
      .m_axi_model_awaddr (awaddr),
      .m_axi_model_awlen  (awlen),
      .m_axi_model_awsize (awsize),
      .m_axi_model_awburst(awburst),
      .m_axi_model_awlock (awlock),
      .m_axi_model_awcache(awcache),
      .m_axi_model_awprot (awprot),
      .m_axi_model_awqos  (awqos),
      .m_axi_model_wvalid (wvalid),
      .m_axi_model_wready (wready),
      .m_axi_model_wdata  (wdata),
      .m_axi_model_wstrb  (wstrb),
      .m_axi_model_wlast  (wlast),
      .m_axi_model_bvalid (bvalid),
      .m_axi_model_bready (bready),
      .m_axi_model_bid    ('0),
      .m_axi_model_bresp  (bresp)
  );

  assign aw_fire = awvalid && awready;
  assign w_fire = wvalid && wready;
  assign b_fire = bvalid && bready;

  // reference frames, by frame number modulo the ring

  assign intake_slot = intake_id_q[1:0] - 2'd1;
  assign aw_slot = aw_id_q[1:0];
  assign frames_open = intake_id_q - fence_id_q;

  // beats of a frame, whole records so far or all of them once it ended
  function automatic logic [REC_CNT_W-1:0] beats_of(logic [REC_CNT_W-1:0] recs, logic ended);
    return ended ? ((recs + 1'b1) >> 1) : (recs >> 1);
  endfunction

  assign aw_ready_beats = beats_of(frame_recs_q[aw_slot], frame_ended_q[aw_slot]);
  assign aw_total_beats = (frame_recs_q[aw_slot] + 1'b1) >> 1;
  assign aw_frame_done = (aw_id_q != intake_id_q) && frame_ended_q[aw_slot] &&
      (aw_next_q == aw_total_beats);

  always_comb begin
    want_awaddr = frame_base_q[aw_slot] + MODEL_ADDR_W'({aw_next_q, 6'd0});
    want_page_beats = REC_CNT_W'(7'd64 - {1'b0, want_awaddr[11:6]});
    want_len = REC_CNT_W'(BURST_MAX_BEATS);
    if (want_page_beats < want_len) begin
      want_len = want_page_beats;
    end
    // a burst ends early only where its frame ended
    want_short_ok = frame_ended_q[aw_slot] && (aw_next_q + REC_CNT_W'(awlen) + 1'b1 ==
        aw_total_beats) && (REC_CNT_W'(awlen) + 1'b1 <= want_len);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_id_q <= '0;
      aw_id_q <= '0;
      aw_next_q <= '0;
      frame_ended_q <= '0;
      frames_started_q <= 1'b0;
    end else begin
      if (send_rec && rec_sof) begin
        intake_id_q <= intake_id_q + 1'b1;
        frame_ended_q[intake_id_q[1:0]] <= rec_eof;
        frames_started_q <= 1'b1;
      end else if (send_marker || (send_rec && rec_eof)) begin
        frame_ended_q[intake_slot] <= 1'b1;
      end
      if (aw_fire && aw_ends_frame) begin
        aw_id_q <= aw_id_q + 1'b1;
        aw_next_q <= '0;
      end else if (aw_fire) begin
        aw_next_q <= aw_next_q + REC_CNT_W'(awlen) + 1'b1;
      end else if (aw_frame_done) begin
        aw_id_q <= aw_id_q + 1'b1;
        aw_next_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_rec && rec_sof) begin
      frame_base_q[intake_id_q[1:0]] <= {frame_base[MODEL_ADDR_W-1:6], 6'd0};
      frame_seq_q[intake_id_q[1:0]] <= frame_seq;
      frame_recs_q[intake_id_q[1:0]] <= REC_CNT_W'(1);
      last_seq_q <= frame_seq;
    end else if (send_rec) begin
      frame_recs_q[intake_slot] <= frame_recs_q[intake_slot] + 1'b1;
    end
  end

  // accepted bursts, for W and B

  assign aw_ends_frame = frame_ended_q[aw_slot] &&
      (aw_next_q + REC_CNT_W'(awlen) + 1'b1 == aw_total_beats);

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      burst_len_q[aw_ptr_q] <= awlen[3:0];
      burst_half_q[aw_ptr_q] <= aw_ends_frame && frame_recs_q[aw_slot][0];
      burst_id_q[aw_ptr_q] <= aw_id_q;
      burst_last_q[aw_ptr_q] <= aw_ends_frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= '0;
      w_ptr_q <= '0;
      b_ptr_q <= '0;
      w_owed_q <= '0;
      b_owed_q <= '0;
      writes_q <= '0;
      w_beat_q <= '0;
    end else begin
      aw_ptr_q <= aw_ptr_q + 4'(aw_fire);
      writes_q <= writes_q + OUT_W'(aw_fire) - OUT_W'(b_fire);
      w_owed_q <= w_owed_q + OUT_W'(aw_fire) - OUT_W'(w_fire && wlast);
      b_owed_q <= b_owed_q + OUT_W'(w_fire && wlast) - OUT_W'(b_fire);
      if (w_fire) begin
        w_ptr_q <= w_ptr_q + 4'(wlast);
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
      end
      b_ptr_q <= b_ptr_q + 4'(b_fire);
    end
  end

  // memory answers a burst only after its last beat
  always_comb begin
    if (bvalid) begin
      assume (b_owed_q != '0);
    end
  end

  // acknowledged records of the frame of the last response

  assign fence_slot = fence_id_q[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q <= 1'b0;
      fence_id_q <= '0;
      acked_beats_q <= '0;
    end else if (b_fire) begin
      fence_valid_q <= 1'b1;
      fence_id_q <= burst_id_q[b_ptr_q];
      acked_beats_q <= ((fence_valid_q && (burst_id_q[b_ptr_q] == fence_id_q)) ? acked_beats_q :
          '0) + REC_CNT_W'(burst_len_q[b_ptr_q]) + 1'b1;
    end
  end

  // records before the line that holds the record below a count, without a division
  function automatic logic [REC_CNT_W-1:0] line_start(logic [REC_CNT_W-1:0] recs,
                                                       logic [COORD_W-1:0] pairs);
    line_start = '0;
    for (int line = 1; line < MAX_LINES; line++) begin
      if (recs > REC_CNT_W'(pairs) * REC_CNT_W'(line)) begin
        line_start = REC_CNT_W'(pairs) * REC_CNT_W'(line);
      end
    end
  endfunction

  // failed writes of the line that holds the last acknowledged record
  assign b_id = burst_id_q[b_ptr_q];
  assign b_same = fence_valid_q && (b_id == fence_id_q);
  assign b_old_beats = b_same ? acked_beats_q : '0;

  always_comb begin
    b_new_recs = (b_old_beats + REC_CNT_W'(burst_len_q[b_ptr_q]) + 1'b1) << 1;
    if (b_new_recs > frame_recs_q[b_id[1:0]]) begin
      b_new_recs = frame_recs_q[b_id[1:0]];
    end
    b_line_start = line_start(b_new_recs, pairs_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_err_q <= 1'b0;
    end else if (b_fire) begin
      tail_err_q <= bresp[1] || (b_same && tail_err_q && ((b_old_beats << 1) > b_line_start));
    end
  end

  // the fence frame ended inside a line, one of that line's bursts failed and every write of the
  // frame is acknowledged
  assign last_line_start = line_start(frame_recs_q[fence_slot], pairs_q);
  assign cut_failed = fence_valid_q && tail_err_q && frame_ended_q[fence_slot] &&
      (acked_beats_q == ((frame_recs_q[fence_slot] + 1'b1) >> 1)) &&
      (frame_recs_q[fence_slot] < last_line_start + REC_CNT_W'(pairs_q));

  always_comb begin
    acked_recs = acked_beats_q << 1;
    if (acked_recs > frame_recs_q[fence_slot]) begin
      acked_recs = frame_recs_q[fence_slot];
    end
    done_lines_recs = '0;
    report_recs = REC_CNT_W'(pairs_q);
    for (int line = 0; line < MAX_LINES; line++) begin
      if (COORD_W'(line) < fence.lines_done) begin
        done_lines_recs = done_lines_recs + REC_CNT_W'(pairs_q);
      end
      if (COORD_W'(line) < line_done.line) begin
        report_recs = report_recs + REC_CNT_W'(pairs_q);
      end
    end
  end

  // lines reported in order

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_next_q <= '0;
      report_id_q <= '0;
    end else if (line_valid) begin
      report_next_q <= line_done.line + 1'b1;
      report_id_q <= fence_id_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      write_in_order : assert (!awvalid || ((aw_id_q != intake_id_q) && (awaddr == want_awaddr)));
      write_split : assert (!awvalid || (REC_CNT_W'(awlen) + 1'b1 == want_len) || want_short_ok);
      write_only_received : assert (!awvalid ||
          (aw_next_q + REC_CNT_W'(awlen) + 1'b1 <= aw_ready_beats));
      write_no_4k_cross : assert (!awvalid || ((awlen < 8'(BURST_MAX_BEATS)) &&
          ((13'(awaddr[11:0]) + 13'({awlen, 6'd0}) + 13'd64) <= 13'(BOUNDARY_BYTES))));
      write_outstanding : assert (writes_q <= OUT_W'(WB_WRITES_MAX));
      write_data_after_address : assert (!wvalid || (w_owed_q != '0));
      write_last_beat : assert (!wvalid || (wlast == (w_beat_q == burst_len_q[w_ptr_q])));
      write_strobe : assert (!wvalid || (wstrb == ((wlast && burst_half_q[w_ptr_q]) ?
          64'h0000_0000_FFFF_FFFF : '1)));
      fence_reset : assert (fence_valid_q || ((fence.seq == '0) && fence.closed &&
          (fence.lines_done == '0)));
      fence_frame : assert (!fence_valid_q || (fence.seq == frame_seq_q[fence_slot]));
      fence_lines_acked : assert (!fence_valid_q || (done_lines_recs <= acked_recs) ||
          (cut_failed && (done_lines_recs == last_line_start + REC_CNT_W'(pairs_q))));
      fence_closed_acked : assert (!fence_valid_q || !fence.closed ||
          (frame_ended_q[fence_slot] &&
          (acked_beats_q == ((frame_recs_q[fence_slot] + 1'b1) >> 1))));
      fence_open_flag : assert (!fence_valid_q || (fence.open == !fence.closed));
      report_acked : assert (!line_valid || (fence_valid_q &&
          (line_done.seq == frame_seq_q[fence_slot]) && ((report_recs <= acked_recs) ||
          (cut_failed && (report_recs == last_line_start + REC_CNT_W'(pairs_q)) && line_done.error))));
      report_cut_line : assert (!closed_pulse || !cut_failed ||
          (done_lines_recs == last_line_start + REC_CNT_W'(pairs_q)));
      report_in_order : assert (!line_valid ||
          (line_done.line == ((report_id_q == fence_id_q) ? report_next_q : '0)));
      write_attributes : assert ((awid == MODEL_AWID) && (awsize == 3'd6) && (awburst == 2'b01) &&
          !awlock && (awcache == 4'b0011) && (awprot == 3'b000) && (awqos == 4'd0));
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover_line_report : cover (line_valid && (line_done.line != '0));
      cover_closed_then_next : cover (aw_fire && (aw_id_q != '0) && fence_valid_q && fence.closed);
      cover_page_split : cover (aw_fire && (want_page_beats < aw_total_beats - aw_next_q));
      cover_cut_frame : cover (aw_fire && aw_ends_frame && (frame_recs_q[aw_slot] <
          REC_CNT_W'(pairs_q * lines_q)));
      cover_cut_report : cover (line_valid && cut_failed && (report_recs > acked_recs));
    end
  end

`ifdef WRITEBACK_INV
  `include "writeback_inv.sv"
`endif

  // unused outputs
  assign unused = ^{wdata, write_error, bresp[0]};

endmodule

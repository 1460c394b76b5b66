module wb_fence_fv
  import egb_pkg::*;
#(
    parameter int unsigned MIN_RECS = 4,
    parameter int unsigned MAX_RECS = 5,
    parameter int unsigned MAX_LINES = 2,
    parameter int unsigned BASE_W = 13,
    parameter int unsigned WB_CREDITS = 4,
    parameter int unsigned WB_BUF_WORDS = 8,
    parameter int unsigned WB_WRITES_MAX = 2,
    parameter int unsigned WB_AWQ_DEPTH = 4
) (
    input logic                    clk,
    input logic                    reset,
    input logic                    send,
    input logic                    send_cut,
    input logic                    watch_pick,
    input logic [MODEL_ADDR_W-1:0] frame_base,
    input logic [ FRAME_SEQ_W-1:0] frame_seq,
    input logic [     COORD_W-1:0] recs_choice,
    input logic [     COORD_W-1:0] lines_choice,
    input logic                    awready,
    input logic                    wready,
    input logic                    bvalid,
    input logic [             1:0] bresp
);

  localparam int unsigned GID_W = 3;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned FRAMES = 2 ** GID_W;
  localparam int unsigned BQ_DEPTH = WB_WRITES_MAX + 4;
  localparam int unsigned AWQ_PTR_W = (WB_AWQ_DEPTH > 1) ? $clog2(WB_AWQ_DEPTH) : 1;
  localparam int unsigned BQ_PTR_W = $clog2(BQ_DEPTH);
  localparam int unsigned OPEN_MAX = 4;

  typedef enum logic [2:0] {
    PLACE_HALF,
    PLACE_BEAT,
    PLACE_BUILD,
    PLACE_AWQ,
    PLACE_BQ
  } place_t;

  // reset at any clock
  logic powered_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    powered_q <= 1'b1;
  end

  assign rst_n = powered_q && !reset;

  // engine: records of each frame in raster order, a cut only after a record
  logic eng_valid;
  egb_wb_rec_t eng_rec;
  egb_snap_t [1:0] eng_snap;
  logic wb_credit;
  logic in_frame_q;
  logic parity_q;
  logic [COORD_W-1:0] x_q;
  logic [COORD_W-1:0] y_q;
  logic [COORD_W-1:0] recs_q;
  logic [COORD_W-1:0] lines_q;
  logic [COORD_W-1:0] line_recs;
  logic [COORD_W-1:0] frame_lines;
  logic [7:0] credits_q;
  logic send_rec;
  logic send_marker;
  logic rec_sof;
  logic rec_eol;
  logic rec_eof;
  logic [MODEL_ADDR_W-1:0] snap_base_q;
  logic [FRAME_SEQ_W-1:0] snap_seq_q;

  assign send_rec = send && !send_cut;
  assign send_marker = send && send_cut;
  assign rec_sof = !in_frame_q;
  assign line_recs = rec_sof ? recs_choice : recs_q;
  assign frame_lines = rec_sof ? lines_choice : lines_q;
  assign rec_eol = (x_q == line_recs - 1'b1);
  assign rec_eof = rec_eol && (y_q == frame_lines - 1'b1);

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
      recs_q <= recs_choice;
      lines_q <= lines_choice;
    end
  end

  // the unit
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
  logic b_fire;

  egb_writeback #(
      .WB_CREDITS(WB_CREDITS),
      .BUF_WORDS (WB_BUF_WORDS),
      .WRITES_MAX(WB_WRITES_MAX),
      .AWQ_DEPTH (WB_AWQ_DEPTH)
  ) u_writeback (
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

  assign b_fire = bvalid && bready;

  // frames by number at the writeback, counted modulo the ring from reset
  logic new_frame;
  logic [GID_W-1:0] gid_in_q;
  logic [GID_W-1:0] gid_beat_q;
  logic [GID_W-1:0] gid_build_q;
  logic [GID_W-1:0] gid_fence_q;
  logic [GID_W-1:0] gid_closed_q;
  logic [GID_W-1:0] gid_awq_q[WB_AWQ_DEPTH];
  logic [GID_W-1:0] gid_bq_q[BQ_DEPTH];
  logic [GID_W-1:0] gid_new;
  logic [FRAME_SEQ_W-1:0] seq_of_q[FRAMES];
  logic [COORD_W-1:0] lines_of_q[FRAMES];
  logic [GID_W-1:0] open_frames;

  assign new_frame = send_rec && rec_sof;
  assign gid_new = gid_in_q + 1'b1;
  assign open_frames = gid_in_q - gid_closed_q;

  // the frame controller keeps fewer than four model frames open at the writeback
  always_comb begin
    if (rst_n) begin
      if (send) begin
        assume (credits_q != '0);
      end
      if (send_marker) begin
        assume (in_frame_q);
      end
      if (new_frame) begin
        assume (frame_base[MODEL_ADDR_W-1:BASE_W] == '0);
        assume (open_frames < GID_W'(OPEN_MAX));
        assume ((recs_choice >= COORD_W'(MIN_RECS)) && (recs_choice <= COORD_W'(MAX_RECS)));
        assume ((lines_choice >= COORD_W'(1)) && (lines_choice <= COORD_W'(MAX_LINES)));
      end
    end
  end

  logic awq_push_fire;
  logic bq_push_fire;

  assign awq_push_fire = u_writeback.awq_push && u_writeback.awq_push_ready;
  assign bq_push_fire = u_writeback.awq_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gid_in_q <= '0;
      gid_beat_q <= '0;
      gid_build_q <= '0;
      gid_fence_q <= '0;
      gid_closed_q <= '0;
    end else begin
      if (new_frame) begin
        gid_in_q <= gid_new;
      end
      if (eng_valid) begin
        gid_beat_q <= new_frame ? gid_new : gid_in_q;
      end
      if (u_writeback.beat_valid_q && !u_writeback.build_close) begin
        gid_build_q <= gid_beat_q;
      end
      if (u_writeback.resp_take && u_writeback.resp_new_frame) begin
        gid_fence_q <= gid_bq_q[u_writeback.u_b_queue.rd_ptr_q];
      end
      if (closed_pulse) begin
        gid_closed_q <= gid_closed_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (new_frame) begin
      seq_of_q[gid_new]   <= frame_seq;
      lines_of_q[gid_new] <= lines_choice;
    end
    if (awq_push_fire) begin
      gid_awq_q[u_writeback.u_aw_queue.wr_ptr_q] <= gid_beat_q;
    end
    if (bq_push_fire) begin
      gid_bq_q[u_writeback.u_b_queue.wr_ptr_q] <= gid_awq_q[u_writeback.u_aw_queue.rd_ptr_q];
    end
  end

  // watched record, from the clock it is passed on until the response of its burst is taken
  logic watch_q;
  logic [GID_W-1:0] watch_gid_q;
  logic [COORD_W-1:0] watch_line_q;
  place_t watch_place_q;
  logic [BQ_PTR_W:0] watch_pos_q;
  logic watch_done;

  assign watch_done = watch_q && (watch_place_q == PLACE_BQ) && (watch_pos_q == '0) &&
      u_writeback.resp_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= 1'b0;
    end else if (!watch_q) begin
      if (send_rec && watch_pick) begin
        watch_q <= 1'b1;
        watch_gid_q <= new_frame ? gid_new : gid_in_q;
        watch_line_q <= y_q;
        watch_place_q <= (u_writeback.rec_odd || rec_eof) ? PLACE_BEAT : PLACE_HALF;
      end
    end else begin
      case (watch_place_q)
        PLACE_HALF: begin
          if (eng_valid) begin
            watch_place_q <= PLACE_BEAT;
          end
        end
        PLACE_BEAT: begin
          if (u_writeback.build_close) begin
            watch_place_q <= PLACE_AWQ;
            watch_pos_q <= (BQ_PTR_W + 1)'(u_writeback.u_aw_queue.count_q) -
                (BQ_PTR_W + 1)'(u_writeback.awq_pop);
          end else begin
            watch_place_q <= PLACE_BUILD;
          end
        end
        PLACE_BUILD: begin
          if (u_writeback.awq_push) begin
            watch_place_q <= PLACE_AWQ;
            watch_pos_q <= (BQ_PTR_W + 1)'(u_writeback.u_aw_queue.count_q) -
                (BQ_PTR_W + 1)'(u_writeback.awq_pop);
          end
        end
        PLACE_AWQ: begin
          if (u_writeback.awq_pop) begin
            if (watch_pos_q == '0) begin
              watch_place_q <= PLACE_BQ;
              watch_pos_q <= (BQ_PTR_W + 1)'(u_writeback.u_b_queue.count_q) -
                  (BQ_PTR_W + 1)'(u_writeback.bq_pop);
            end else begin
              watch_pos_q <= watch_pos_q - 1'b1;
            end
          end
        end
        default: begin
          if (watch_done) begin
            watch_q <= 1'b0;
          end else if (u_writeback.bq_pop) begin
            watch_pos_q <= watch_pos_q - 1'b1;
          end
        end
      endcase
    end
  end

  // the fence one clock before
  logic prev_q;
  egb_fence_t fence_prev_q;
  logic b_fire_prev_q;
  logic closed_pulse_prev_q;
  logic [GID_W-1:0] gid_fence_prev_q;
  logic fence_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= 1'b0;
    end else begin
      prev_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    fence_prev_q <= fence;
    b_fire_prev_q <= b_fire;
    closed_pulse_prev_q <= closed_pulse;
    gid_fence_prev_q <= gid_fence_q;
  end

  assign fence_move = prev_q && fence_prev_q.closed && !fence.closed;

  // fence guarantees and the watched record
  logic [GID_W-1:0] watch_ahead;

  assign watch_ahead = watch_gid_q - gid_fence_q;

  always_comb begin
    if (rst_n) begin
      fence_open_flag : assert (fence.open == !fence.closed);
      fence_move_step : assert (!fence_move || ((fence.lines_done == '0) && b_fire_prev_q &&
          (gid_fence_q == gid_fence_prev_q + 1'b1)));
      fence_frame_seq : assert (!u_writeback.fence_valid_q || (fence.seq == seq_of_q[gid_fence_q]));
      fence_hold : assert (!prev_q || fence_move || ((fence.seq == fence_prev_q.seq) &&
          (gid_fence_q == gid_fence_prev_q) &&
          (!fence_prev_q.closed || fence.closed) &&
          ((fence.lines_done == fence_prev_q.lines_done) ||
          (fence.lines_done == fence_prev_q.lines_done + 1'b1)) &&
          (!fence_prev_q.closed || (fence.lines_done == fence_prev_q.lines_done))));
      fence_close_pulse : assert ((!closed_pulse || !fence.closed) && (!prev_q ||
          (closed_pulse_prev_q == (fence.closed && !fence_prev_q.closed))));
      fence_reset : assert (prev_q || ((fence.seq == '0) && fence.closed &&
          (fence.lines_done == '0)));
      fence_lines : assert (!u_writeback.fence_valid_q ? (fence.lines_done == '0) :
          (fence.lines_done <= lines_of_q[gid_fence_q]));
      fence_intake : assert ((GID_W'(gid_in_q - gid_fence_q) <= GID_W'(OPEN_MAX)) &&
          (!in_frame_q || (gid_fence_q != gid_in_q) || (!fence.closed &&
          (fence.lines_done <= y_q))));
      fence_watched : assert (!watch_q || ((watch_ahead != '0) && (watch_ahead <= GID_W'(OPEN_MAX)))
          || ((watch_ahead == '0) && !fence.closed && (fence.lines_done <= watch_line_q)));
    end
  end

  // reachability
  always_comb begin
    if (rst_n) begin
      cover_watch_line : cover (watch_q && (watch_ahead == '0) && (watch_line_q != '0) &&
          (fence.lines_done == watch_line_q));
      cover_watch_move : cover (watch_q && fence_move && (watch_ahead == '0));
      cover_watch_done : cover (watch_done && (watch_line_q != '0));
      cover_second_frame : cover (fence_move && (gid_fence_q == GID_W'(2)));
    end
  end

`ifdef FENCE_INV
  `include "wb_fence_inv.sv"
`endif

  logic unused;
  assign unused = ^{wdata, wstrb, wvalid, wlast, awaddr, awlen, awid, awsize, awburst, awlock,
      awcache, awprot, awqos, line_valid, line_done, write_error, fence.open};

endmodule

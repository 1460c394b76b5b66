// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_fetch_chk
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 8,
    parameter int unsigned BUF_WORDS = 1024,
    parameter int unsigned USED_W = 11,
    parameter int unsigned OUT_W = 4,
    parameter int unsigned TRACK_W = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              fc_fetch_start,
    input egb_snap_t                         fc_fetch_snap,
    input logic                              eng_fetch_cut,
    input logic                              fetch_fc_idle,
    input logic                              start_held_q,
    input logic                              start_take,
    input logic                              start_prev_cut_q,
    input logic                              start_follows,
    input logic           [MODEL_ADDR_W-1:0] start_base_q,
    input logic           [      PAIR_W-1:0] start_pairs_q,
    input logic                              prev_valid_q,
    input logic           [ FRAME_SEQ_W-1:0] prev_seq_q,
    input logic                              wait_closed_q,
    input logic                              fence_seen_q,
    input egb_fence_t                        wb_fetch_fence,
    input logic                              ar_fire,
    input logic                              ar_single_q,
    input logic                              r_fire,
    input logic                              r_dropping,
    input logic           [      USED_W-1:0] reserved_q,
    input logic           [      USED_W-1:0] used_q,
    input logic           [       OUT_W-1:0] outstanding,
    input logic                              fetch_eng_valid,
    input logic                              fetch_eng_ready,
    input egb_fetch_rec_t                    fetch_eng_rec,
    input logic                              m_axi_model_arvalid,
    input logic                              m_axi_model_arready,
    input logic           [MODEL_ADDR_W-1:0] m_axi_model_araddr,
    input logic           [             7:0] m_axi_model_arlen,
    input logic           [  MODEL_ID_W-1:0] m_axi_model_arid,
    input logic           [             2:0] m_axi_model_arsize,
    input logic           [             1:0] m_axi_model_arburst,
    input logic                              m_axi_model_arlock,
    input logic           [             3:0] m_axi_model_arcache,
    input logic           [             2:0] m_axi_model_arprot,
    input logic           [             3:0] m_axi_model_arqos,
    input logic                              m_axi_model_rvalid,
    input logic                              m_axi_model_rready,
    input logic                              m_axi_model_rlast,
    input logic                              r_open_q,
    input logic                              r_slice_valid,
    input logic           [             1:0] r_slice_count,
    // only the last and error bits of a held beat are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [MODEL_DATA_W+1:0] r_slice_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              ram_read,
    input logic           [     TRACK_W-1:0] track_count
);

  logic [MODEL_ADDR_W-1:0] frame_base_q;
  logic [      PAIR_W-1:0] frame_pairs_q;
  logic [MODEL_ADDR_W-1:0] next_addr_q;
  logic                    next_valid_q;
  logic [            31:0] burst_first;
  logic [            31:0] burst_recs;
  logic [            31:0] burst_last_line;
  logic [ FRAME_SEQ_W-1:0] fence_ahead;
  logic                    fence_allows;

  // frame position seen on AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (start_take) begin
      next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      frame_base_q  <= start_base_q;
      frame_pairs_q <= start_pairs_q;
      next_addr_q   <= start_base_q;
    end else if (ar_fire) begin
      next_addr_q <= m_axi_model_araddr + MODEL_ADDR_W'({m_axi_model_arlen + 8'd1, 6'd0});
    end
  end

  // independent fence check, simulation only
  assign burst_first = 32'((m_axi_model_araddr - frame_base_q) >> 5);
  assign burst_recs = 32'((int'(m_axi_model_arlen) + 1) * 2) - 32'(ar_single_q);
  assign burst_last_line = (burst_first + burst_recs - 1) / 32'(frame_pairs_q);
  assign fence_ahead = wb_fetch_fence.seq - prev_seq_q;
  assign fence_allows = !prev_valid_q || (fence_seen_q && (
      ((fence_ahead != '0) && (fence_ahead < 8'd128)) ||
      ((fence_ahead == '0) && wb_fetch_fence.closed) ||
      ((fence_ahead == '0) && !wait_closed_q &&
       (32'(wb_fetch_fence.lines_done) > burst_last_line))));

  // reference sequencer, the frame being read and the start held behind it
  localparam int unsigned DRAIN_BASE = 24;

  logic ref_held_q;
  logic [MODEL_ADDR_W-1:0] ref_held_base_q;
  int unsigned ref_held_pairs_q;
  int unsigned ref_held_total_q;
  logic [FRAME_SEQ_W-1:0] ref_held_seq_q;
  logic ref_held_geom_q;
  logic ref_cur_valid_q;
  logic [MODEL_ADDR_W-1:0] ref_cur_base_q;
  int unsigned ref_cur_pairs_q;
  int unsigned ref_cur_total_q;
  int unsigned ref_cur_next_q;
  logic [FRAME_SEQ_W-1:0] ref_cur_seq_q;
  logic ref_cur_geom_q;
  logic ref_cur_fenced_q;
  logic ref_cur_stopped_q;
  logic ref_cur_one_more_q;
  logic ref_prev_valid_q;
  logic [FRAME_SEQ_W-1:0] ref_prev_seq_q;
  logic ref_held_follows;
  logic ref_cur_active;
  logic ar_new_frame;
  logic [MODEL_ADDR_W-1:0] want_base;
  int unsigned want_pairs;
  int unsigned want_total;
  int unsigned want_first;
  logic want_prev_valid;
  logic want_geom;
  logic [MODEL_ADDR_W-1:0] want_addr;
  int unsigned want_beats;
  int unsigned want_last_rec;
  int unsigned want_last_line;
  logic want_fence_ok;

  assign ref_held_follows = (ref_held_seq_q == ref_cur_seq_q + 1'b1);
  assign ref_cur_active = ref_cur_valid_q && (ref_cur_next_q < ref_cur_total_q) &&
      (!ref_cur_stopped_q || ref_cur_one_more_q);
  assign ar_new_frame = !ref_cur_active;

  // which frame the fence shows
  // The fence leaves a frame only for a newer one, and every frame it shows
  // opens before it closes. A frame shown after the first read of a frame,
  // with that frame's sequence number, is therefore that frame, even where a
  // bypass run made an older frame's number alias with it.
  logic cur_opened_q;
  logic prev_opened_q;
  logic fence_shows_cur;
  logic fence_shows_prev;

  assign fence_shows_cur = ref_cur_valid_q && (wb_fetch_fence.seq == ref_cur_seq_q) &&
      (cur_opened_q || !wb_fetch_fence.closed);
  assign fence_shows_prev = !fence_shows_cur && ref_prev_valid_q &&
      (wb_fetch_fence.seq == ref_prev_seq_q) && (prev_opened_q || !wb_fetch_fence.closed);

  always_comb begin
    if (ar_new_frame) begin
      want_base = ref_held_base_q;
      want_pairs = ref_held_pairs_q;
      want_total = ref_held_total_q;
      want_first = 0;
      want_prev_valid = ref_cur_valid_q && ref_held_follows;
      want_geom = ref_held_geom_q;
    end else begin
      want_base = ref_cur_base_q;
      want_pairs = ref_cur_pairs_q;
      want_total = ref_cur_total_q;
      want_first = ref_cur_next_q;
      want_prev_valid = ref_prev_valid_q && ref_cur_fenced_q;
      want_geom = ref_cur_geom_q;
    end
    want_addr  = want_base + MODEL_ADDR_W'({want_first, 5'd0});
    want_beats = (want_total - want_first + 1) >> 1;
    if (64 - int'(want_addr[11:6]) < want_beats) begin
      want_beats = 64 - int'(want_addr[11:6]);
    end
    if (BURST_MAX_BEATS < want_beats) begin
      want_beats = BURST_MAX_BEATS;
    end
    want_last_rec = want_first + (want_beats * 2) - 1;
    if (want_last_rec >= want_total) begin
      want_last_rec = want_total - 1;
    end
    want_last_line = (want_pairs == 0) ? 0 : (want_last_rec / want_pairs);
    want_fence_ok = !want_prev_valid || (!ar_new_frame && fence_shows_cur) ||
        ((ar_new_frame ? fence_shows_cur : fence_shows_prev) && (wb_fetch_fence.closed ||
        (!want_geom && (int'(wb_fetch_fence.lines_done) > want_last_line))));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_held_q <= 1'b0;
      ref_cur_valid_q <= 1'b0;
      ref_cur_stopped_q <= 1'b0;
      ref_cur_one_more_q <= 1'b0;
      ref_prev_valid_q <= 1'b0;
      ref_cur_fenced_q <= 1'b0;
      cur_opened_q <= 1'b0;
      prev_opened_q <= 1'b0;
    end else begin
      if (fc_fetch_start) begin
        ref_held_q <= 1'b1;
      end
      if (ar_fire && ar_new_frame) begin
        ref_held_q <= 1'b0;
        ref_cur_valid_q <= 1'b1;
        ref_prev_valid_q <= ref_cur_valid_q;
        ref_cur_fenced_q <= ref_held_follows;
        ref_cur_stopped_q <= 1'b0;
        ref_cur_one_more_q <= 1'b0;
      end else if (eng_fetch_cut) begin
        ref_cur_stopped_q  <= 1'b1;
        ref_cur_one_more_q <= m_axi_model_arvalid && !m_axi_model_arready && !ar_new_frame;
      end else if (ar_fire) begin
        ref_cur_one_more_q <= 1'b0;
      end
      if (ar_fire && ar_new_frame) begin
        prev_opened_q <= cur_opened_q || !wb_fetch_fence.closed;
        cur_opened_q  <= 1'b0;
      end else if (!wb_fetch_fence.closed) begin
        prev_opened_q <= 1'b1;
        cur_opened_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fc_fetch_start) begin
      ref_held_base_q <= {fc_fetch_snap.cfg.model_base[MODEL_ADDR_W-1:6], 6'd0};
      ref_held_pairs_q <= int'(fc_fetch_snap.cfg.width[COORD_W-1:1]);
      ref_held_total_q <= int'(fc_fetch_snap.cfg.width[COORD_W-1:1]) *
          int'(fc_fetch_snap.cfg.height);
      ref_held_seq_q <= fc_fetch_snap.seq;
      ref_held_geom_q <= fc_fetch_snap.geom_change;
    end
    if (ar_fire) begin
      ref_cur_next_q <= want_first + (want_beats * 2);
      if (ar_new_frame) begin
        ref_cur_base_q  <= ref_held_base_q;
        ref_cur_pairs_q <= ref_held_pairs_q;
        ref_cur_total_q <= ref_held_total_q;
        ref_cur_seq_q   <= ref_held_seq_q;
        ref_cur_geom_q  <= ref_held_geom_q;
        ref_prev_seq_q  <= ref_cur_seq_q;
      end
    end
  end

  // read bursts accepted and not yet finished on R
  int unsigned bursts_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open_q <= 0;
    end else begin
      bursts_open_q <= bursts_open_q + int'(ar_fire) -
          int'(m_axi_model_rvalid && m_axi_model_rready && m_axi_model_rlast);
    end
  end

  // one frame started while idle, with a memory and an engine that never wait
  // The proof bounds a 32-record frame by 56 cycles. The bound here keeps its
  // 24 cycles of latency and adds one cycle per record delivered.
  logic drain_watch_q;
  int unsigned drain_since_q;
  int unsigned drain_limit_q;
  logic drain_env_ok;

  assign drain_env_ok = m_axi_model_arready && fetch_eng_ready && !eng_fetch_cut &&
      (m_axi_model_rvalid == (bursts_open_q != 0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_watch_q <= 1'b0;
      drain_since_q <= 0;
      drain_limit_q <= 0;
    end else if (fc_fetch_start) begin
      drain_watch_q <= fetch_fc_idle && drain_env_ok;
      drain_since_q <= 1;
      drain_limit_q <= DRAIN_BASE + int'(fc_fetch_snap.cfg.width[COORD_W-1:1]) *
          int'(fc_fetch_snap.cfg.height);
    end else if (drain_watch_q) begin
      drain_watch_q <= drain_env_ok && (drain_since_q < drain_limit_q);
      drain_since_q <= drain_since_q + 1;
    end
  end

  // reference rules on AR
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid && ar_new_frame |-> ref_held_q)
  else $error("read burst of a frame with no start held");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_arvalid |-> m_axi_model_araddr == want_addr)
  else $error("read burst not at the next record of its frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid |-> int'(m_axi_model_arlen) + 1 == want_beats)
  else $error("read burst length other than 16 beats, the 4 KB page or the frame end");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_arvalid |-> want_fence_ok)
  else $error("read burst presented before the fence allows its last line");

  assert property (@(posedge clk) disable iff (!rst_n) bursts_open_q <= FETCH_OUTSTANDING)
  else $error("more read bursts open on AR and R than allowed");

  assert property (@(posedge clk) disable iff (!rst_n)
      (m_axi_model_arid == MODEL_ARID) && (m_axi_model_arsize == 3'd6) &&
      (m_axi_model_arburst == 2'b01) && !m_axi_model_arlock && (m_axi_model_arcache == 4'b0011) &&
      (m_axi_model_arprot == 3'b000) && (m_axi_model_arqos == 4'd0))
  else $error("fixed AR attribute changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      drain_watch_q && drain_env_ok && (drain_since_q >= drain_limit_q) |->
      fetch_fc_idle && ref_cur_valid_q && (ref_cur_next_q >= ref_cur_total_q))
  else $error("frame not read and delivered in time with nothing waiting");

  // address channel rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid && !m_axi_model_arready |=> m_axi_model_arvalid &&
      $stable(
      m_axi_model_araddr
  ) && $stable(
      m_axi_model_arlen
  ))
  else $error("AR changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid |-> (m_axi_model_arlen < 8'(BURST_MAX_BEATS)) &&
      (m_axi_model_araddr[5:0] == 6'd0) &&
      ((13'(m_axi_model_araddr[11:0]) + 13'((int'(m_axi_model_arlen) + 1) * MODEL_BEAT_BYTES)) <= 13'(BOUNDARY_BYTES)))
  else $error("read burst too long, misaligned or crossing 4 KB");

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> next_valid_q && (m_axi_model_araddr == next_addr_q))
  else $error("read burst out of address order");

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> fence_allows)
  else $error("read burst overtook the fence");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUT_W'(FETCH_OUTSTANDING))
  else $error("too many read bursts outstanding");

  // read data and buffer
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_rvalid |-> outstanding != '0)
  else $error("R beat with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire && !r_dropping |-> reserved_q != '0)
  else $error("R beat without reserved space");

  assert property (@(posedge clk) disable iff (!rst_n) used_q <= USED_W'(BUF_WORDS))
  else $error("fetch buffer overfilled");

  // R slice at the port
  int unsigned slice_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_beats_q <= 0;
    end else begin
      slice_beats_q <= slice_beats_q + int'(m_axi_model_rvalid && m_axi_model_rready) - int'(r_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (slice_beats_q == int'(r_slice_count)) && (slice_beats_q <= 2))
  else $error("R beats lost or repeated in the slice");

  assert property (@(posedge clk) disable iff (!rst_n) !r_open_q |-> !m_axi_model_rready)
  else $error("R taken while the fetch leaves reset");

  // the port stays at one beat per clock unless the buffer ram was read
  assert property (@(posedge clk) disable iff (!rst_n) r_open_q && !m_axi_model_rready |-> $past(
      ram_read
  ))
  else $error("R refused with the buffer ram free");

  assert property (@(posedge clk) disable iff (!rst_n) r_slice_valid |-> track_count != '0)
  else $error("R beat held with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(track_count) <= int'(outstanding) + int'(r_slice_count))
  else $error("more bursts tracked than on the port and in the slice");

  assert property (@(posedge clk) disable iff (!rst_n) r_slice_valid |-> !$isunknown(
      r_slice_beat[MODEL_DATA_W+1-:2]
  ))
  else $error("unknown last or error bit in the R slice");

  // fence lemma of the formal proof, on the ports and the take
  logic [FRAME_SEQ_W-1:0] lemma_held_seq_q;
  logic lemma_held_geom_q;
  int unsigned lemma_held_height_q;
  logic lemma_had_q;
  logic [FRAME_SEQ_W-1:0] lemma_frame_seq_q;
  logic [FRAME_SEQ_W-1:0] lemma_before_seq_q;
  logic lemma_geom_q;
  int unsigned lemma_height_q;
  logic lemma_fenced_q;
  logic lemma_take_fenced;
  logic lemma_seen_q;
  logic lemma_ahead_q;
  logic lemma_closed_q;
  int unsigned lemma_lines_q;
  logic [FRAME_SEQ_W-1:0] lemma_ahead;
  logic lemma_shows_before;
  int unsigned lemma_last_rec;
  int unsigned lemma_last_line;
  logic lemma_allowed;

  always_ff @(posedge clk) begin
    if (fc_fetch_start) begin
      lemma_held_seq_q    <= fc_fetch_snap.seq;
      lemma_held_geom_q   <= fc_fetch_snap.geom_change;
      lemma_held_height_q <= int'(fc_fetch_snap.cfg.height);
    end
    if (start_take) begin
      lemma_geom_q   <= lemma_held_geom_q;
      lemma_height_q <= lemma_held_height_q;
    end
  end

  assign lemma_take_fenced = lemma_had_q && (lemma_held_seq_q == lemma_frame_seq_q + 1'b1);
  assign lemma_ahead = wb_fetch_fence.seq - lemma_before_seq_q;
  assign lemma_shows_before = lemma_seen_q && (lemma_ahead == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lemma_had_q        <= 1'b0;
      lemma_frame_seq_q  <= '0;
      lemma_before_seq_q <= '0;
      lemma_fenced_q     <= 1'b0;
      lemma_seen_q       <= 1'b0;
      lemma_ahead_q      <= 1'b0;
      lemma_closed_q     <= 1'b0;
      lemma_lines_q      <= 0;
    end else if (start_take) begin
      lemma_had_q        <= 1'b1;
      lemma_frame_seq_q  <= lemma_held_seq_q;
      lemma_before_seq_q <= lemma_frame_seq_q;
      lemma_fenced_q     <= lemma_take_fenced;
      lemma_seen_q       <= lemma_take_fenced && (lemma_seen_q || !wb_fetch_fence.closed);
      lemma_ahead_q      <= 1'b0;
      lemma_closed_q     <= 1'b0;
      lemma_lines_q      <= 0;
    end else begin
      if (!wb_fetch_fence.closed) begin
        lemma_seen_q <= 1'b1;
      end
      if (lemma_seen_q && (lemma_ahead != '0) && !lemma_ahead[FRAME_SEQ_W-1]) begin
        lemma_ahead_q <= 1'b1;
      end
      if (lemma_shows_before && wb_fetch_fence.closed) begin
        lemma_closed_q <= 1'b1;
      end
      if (lemma_shows_before && (int'(wb_fetch_fence.lines_done) > lemma_lines_q)) begin
        lemma_lines_q <= int'(wb_fetch_fence.lines_done);
      end
    end
  end

  // last line of the burst on AR, by its address and length
  always_comb begin
    lemma_last_rec = burst_first + 32'((int'(m_axi_model_arlen) + 1) * 2) - 1;
    if ((int'(frame_pairs_q) == 0) || (lemma_height_q == 0)) begin
      lemma_last_line = 0;
    end else begin
      if ((m_axi_model_araddr < frame_base_q) ||
          (lemma_last_rec >= int'(frame_pairs_q) * lemma_height_q)) begin
        lemma_last_rec = int'(frame_pairs_q) * lemma_height_q - 1;
      end
      lemma_last_line = lemma_last_rec / int'(frame_pairs_q);
    end
  end

  assign lemma_allowed = lemma_had_q && (!lemma_fenced_q || lemma_ahead_q || lemma_closed_q ||
      (!lemma_geom_q && (lemma_lines_q > lemma_last_line)));

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_arvalid |-> lemma_allowed)
  else $error("read burst presented before the fence showed its last line done since the take");

  // bursts of the frame taken, none past its end and after its cut only the one presented
  int unsigned take_left_q;
  logic take_stopped_q;
  logic take_one_more_q;
  int unsigned take_burst_recs;

  assign take_burst_recs = (int'(m_axi_model_arlen) + 1) * 2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_left_q     <= 0;
      take_stopped_q  <= 1'b0;
      take_one_more_q <= 1'b0;
    end else if (start_take) begin
      take_left_q     <= int'(start_pairs_q) * lemma_held_height_q;
      take_stopped_q  <= 1'b0;
      take_one_more_q <= 1'b0;
    end else begin
      if (ar_fire) begin
        take_left_q <= (take_burst_recs >= take_left_q) ? 0 : take_left_q - take_burst_recs;
      end
      if (eng_fetch_cut) begin
        take_stopped_q  <= 1'b1;
        take_one_more_q <= m_axi_model_arvalid && !m_axi_model_arready;
      end else if (ar_fire) begin
        take_one_more_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid |-> (take_left_q != 0) && (!take_stopped_q || take_one_more_q))
  else $error("read burst past its frame's end or after its cut");

  // starts and delivery
  assert property (@(posedge clk) disable iff (!rst_n) fc_fetch_start |-> !start_held_q)
  else $error("second start while one is held");

  // a start after a cut frame waits for the cut of the frame read since the last start
  logic cut_since_take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_since_take_q <= 1'b0;
    end else if (eng_fetch_cut) begin
      cut_since_take_q <= 1'b1;
    end else if (start_take) begin
      cut_since_take_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) start_take && start_prev_cut_q |-> cut_since_take_q)
  else $error("start after a cut frame taken before that frame's cut");

  // a frame after a bypass run reads unfenced, so every earlier write must have landed
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && !start_follows |-> wb_fetch_fence.closed && (outstanding == '0))
  else $error("frame after a bypass run started with writes or reads outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_eng_valid && !fetch_eng_ready && !eng_fetch_cut |=>
      fetch_eng_valid && $stable(
      fetch_eng_rec
  ))
  else $error("record changed before it was taken");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{wb_fetch_fence.open, fc_fetch_snap.invalidate};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_fetch egb_fetch_chk #(
    .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
    .BUF_WORDS(BUF_WORDS),
    .USED_W(USED_W),
    .OUT_W(OUT_W),
    .TRACK_W(TRACK_W)
) u_fetch_chk (.*);

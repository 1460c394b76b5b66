// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_model_dma_chk
  import egb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          m_axi_model_arvalid,
    input logic                          m_axi_model_arready,
    input logic       [MODEL_ADDR_W-1:0] m_axi_model_araddr,
    input logic       [             7:0] m_axi_model_arlen,
    input logic                          m_axi_model_awvalid,
    input logic                          m_axi_model_awready,
    input logic       [MODEL_ADDR_W-1:0] m_axi_model_awaddr,
    input logic       [             7:0] m_axi_model_awlen,
    input logic                          m_axi_model_wvalid,
    input logic                          m_axi_model_wready,
    input logic                          m_axi_model_bvalid,
    input logic                          m_axi_model_bready,
    input logic                          fc_fetch_start,
    input egb_snap_t                     fc_fetch_snap,
    input logic                          fc_fetch_prev_cut,
    input logic                          fetch_eng_valid,
    input logic                          fetch_eng_ready,
    input logic                          eng_fetch_cut,
    input logic                          eng_wb_valid,
    input egb_wb_rec_t                   eng_wb_rec,
    input egb_snap_t  [             1:0] eng_snap,
    input logic                          wb_fc_closed
);

  localparam int unsigned BEAT_W = MODEL_ADDR_W - 6;

  typedef logic [BEAT_W-1:0] beat_t;

  typedef enum logic [1:0] {
    BEAT_READ,
    BEAT_WRITTEN
  } beat_state_e;

  typedef struct {
    beat_t  first;
    int     beats;
    longint upto;
  } burst_t;

  typedef struct {
    int unsigned            records;
    logic [FRAME_SEQ_W-1:0] seq;
    logic                   prev_cut;
    logic                   cut_seen;
  } frame_t;

  // state of every beat that a frame read and has not yet settled
  beat_state_e beat_q[beat_t];
  burst_t aw_queue[$];

  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic read_clash;
  logic write_clash;

  assign ar_fire = m_axi_model_arvalid && m_axi_model_arready;
  assign aw_fire = m_axi_model_awvalid && m_axi_model_awready;
  assign w_fire = m_axi_model_wvalid && m_axi_model_wready;
  assign b_fire = m_axi_model_bvalid && m_axi_model_bready;

  always_comb begin
    read_clash  = 1'b0;
    write_clash = 1'b0;
    for (int beat = 0; beat < BURST_MAX_BEATS; beat++) begin
      if (m_axi_model_arvalid && (beat <= int'(m_axi_model_arlen)) &&
          beat_q.exists(m_axi_model_araddr[MODEL_ADDR_W-1:6] + BEAT_W'(beat))) begin
        read_clash = 1'b1;
      end
      if (m_axi_model_awvalid && (beat <= int'(m_axi_model_awlen)) &&
          (!beat_q.exists(m_axi_model_awaddr[MODEL_ADDR_W-1:6] + BEAT_W'(beat)) ||
           (beat_q[m_axi_model_awaddr[MODEL_ADDR_W-1:6] + BEAT_W'(beat)] != BEAT_READ))) begin
        write_clash = 1'b1;
      end
    end
  end

  // frames at the writeback, and the W beats each still owes
  logic wb_open_q;
  beat_t wb_base_q;
  int wb_sent_q;
  int wb_region_q;
  int frame_beats_q[$];
  int frame_open_q;
  int wout_done_q;
  int buffer_frames;
  logic in_rec;
  logic in_start;
  logic in_cut;
  logic in_eof;
  egb_snap_t in_snap;

  assign in_rec = eng_wb_valid && !eng_wb_rec.cut;
  assign in_cut = eng_wb_valid && eng_wb_rec.cut;
  assign in_start = (in_rec && eng_wb_rec.sof) || (in_cut && !wb_open_q);
  assign in_eof = in_rec && eng_wb_rec.eof;
  assign in_snap = eng_snap[eng_wb_rec.parity];
  assign buffer_frames = frame_beats_q.size() + frame_open_q;

  // frames ended at the writeback, by the beat count up to their end
  longint aw_total_q;
  longint ended_beats_q;
  longint frame_end_q[$];
  int unsigned sent_frames_q;

  // frames started at the fetch, in the order the engine and the writeback take them
  frame_t frame_q[int unsigned];
  int unsigned started_q;
  int unsigned take_frame_q;
  int unsigned take_count_q;
  logic read_valid_q;
  int unsigned read_frame_q;
  int unsigned read_next_q;
  logic read_stopped_q;
  logic read_one_more_q;
  logic take_fire;

  assign take_fire = fetch_eng_valid && fetch_eng_ready;

  // the beat map is updated in place, several times a cycle
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q.delete();
      aw_queue.delete();
      frame_beats_q.delete();
      wb_open_q <= 1'b0;
      wb_sent_q <= 0;
      frame_open_q <= 0;
      wout_done_q <= 0;
      aw_total_q <= 0;
      ended_beats_q <= 0;
      frame_end_q.delete();
      sent_frames_q <= 0;
      frame_q.delete();
      started_q <= 0;
      take_frame_q <= 0;
      take_count_q <= 0;
      read_valid_q <= 1'b0;
      read_frame_q <= 0;
      read_next_q <= 0;
      read_stopped_q <= 1'b0;
      read_one_more_q <= 1'b0;
    end else begin
      automatic int sent = wb_sent_q;
      automatic int done = wout_done_q;
      automatic beat_t base = wb_base_q;
      automatic int region = wb_region_q;
      automatic longint aw_total = aw_total_q;
      automatic logic take_full;
      automatic int unsigned take_frame;
      automatic int unsigned take_index;
      automatic int unsigned taken_frames;
      automatic logic read_done;
      automatic int unsigned ar_frame;
      automatic int unsigned frame;
      automatic int unsigned count;
      automatic int unsigned acked;
      automatic int ended_beats;

      // the engine's frame, which keeps its last record taken until the next take or its cut,
      // because a cut after a half pair can follow the last record
      take_full = (take_frame_q < started_q) && (take_count_q == frame_q[take_frame_q].records);
      take_frame = take_full ? take_frame_q + 1 : take_frame_q;
      take_index = take_full ? 0 : take_count_q;
      taken_frames = take_frame_q + 32'(take_full || eng_fetch_cut);

      // the frame being read, a burst presented at its cut being its last
      read_done = !read_valid_q || (read_next_q >= (frame_q[read_frame_q].records + 1) / 2) ||
          (read_stopped_q && !read_one_more_q);
      ar_frame = !read_valid_q ? 0 : (read_done ? read_frame_q + 1 : read_frame_q);

      // the engine takes only records whose beat its frame has requested
      if (take_fire) begin
        assert ((take_frame < started_q) && read_valid_q && ((read_frame_q > take_frame) ||
                ((read_frame_q == take_frame) && (take_index / 2 < read_next_q))))
        else $error("record taken before its frame requested its beat");
      end

      // the frame after a cut frame reads only once the cut has reached the fetch
      if (ar_fire) begin
        assert (ar_frame < started_q)
        else $error("model read of a frame never started");
        if (read_done && (ar_frame < started_q) && (ar_frame != 0)) begin
          assert (!frame_q[ar_frame].prev_cut || frame_q[ar_frame-1].cut_seen)
          else $error("frame after a cut read before the cut reached the fetch");
        end
      end

      // frames end at the writeback in the order they started, after the engine took them
      if (in_start) begin
        assert ((sent_frames_q < started_q) && (in_snap.seq == frame_q[sent_frames_q].seq))
        else $error("frame at the writeback out of the order of starts");
      end
      if (in_eof || in_cut) begin
        assert (sent_frames_q < taken_frames)
        else $error("frame ended at the writeback before the engine took it");
      end

      // a frame closes only after it ended and every write of it has its response
      if (wb_fc_closed) begin
        assert (frame_end_q.size() != 0)
        else $error("frame closed before it ended at the writeback");
        acked = b_fire ? 1 : 0;
        if (frame_end_q.size() != 0) begin
          assert ((aw_total_q >= frame_end_q[0]) &&
                  ((aw_queue.size() <= acked) || (aw_queue[acked].upto > frame_end_q[0])))
          else $error("frame closed before all of its writes were acknowledged");
        end
      end

      // starts, reads, takes and cuts
      if (fc_fetch_start) begin
        frame_q[started_q] = '{records: int'(fc_fetch_snap.cfg.width[COORD_W-1:1]) *
                                        int'(fc_fetch_snap.cfg.height),
                               seq: fc_fetch_snap.seq,
                               prev_cut: fc_fetch_prev_cut,
                               cut_seen: 1'b0};
        started_q <= started_q + 1;
      end
      if (ar_fire) begin
        read_valid_q <= 1'b1;
        read_frame_q <= ar_frame;
        read_next_q <= (read_done ? 0 : read_next_q) + int'(m_axi_model_arlen) + 1;
        read_one_more_q <= 1'b0;
        if (read_done) begin
          read_stopped_q <= 1'b0;
        end
      end
      frame = take_frame_q;
      count = take_count_q;
      if (take_fire) begin
        frame = take_frame;
        count = take_index + 1;
      end
      if (eng_fetch_cut) begin
        if (frame_q.exists(frame)) begin
          frame_q[frame].cut_seen = 1'b1;
        end
        if (read_valid_q && (read_frame_q == frame) && !read_done) begin
          read_stopped_q  <= 1'b1;
          read_one_more_q <= m_axi_model_arvalid && !m_axi_model_arready;
        end
        frame++;
        count = 0;
      end
      take_frame_q <= frame;
      take_count_q <= count;

      // reads open a beat, writes and responses settle it
      if (ar_fire) begin
        for (int beat = 0; beat <= int'(m_axi_model_arlen); beat++) begin
          beat_q[m_axi_model_araddr[MODEL_ADDR_W-1:6]+BEAT_W'(beat)] = BEAT_READ;
        end
      end
      if (aw_fire) begin
        for (int beat = 0; beat <= int'(m_axi_model_awlen); beat++) begin
          beat_q[m_axi_model_awaddr[MODEL_ADDR_W-1:6]+BEAT_W'(beat)] = BEAT_WRITTEN;
        end
        aw_total = aw_total + longint'(m_axi_model_awlen) + 1;
        aw_queue.push_back('{first: m_axi_model_awaddr[MODEL_ADDR_W-1:6],
                             beats: int'(m_axi_model_awlen) + 1,
                             upto: aw_total});
      end
      if (b_fire && (aw_queue.size() != 0)) begin
        for (int beat = 0; beat < aw_queue[0].beats; beat++) begin
          beat_q.delete(aw_queue[0].first + BEAT_W'(beat));
        end
        void'(aw_queue.pop_front());
      end

      // frame intake
      if (in_start) begin
        base = in_snap.cfg.model_base[MODEL_ADDR_W-1:6];
        region = (int'(in_snap.cfg.width[COORD_W-1:1]) * int'(in_snap.cfg.height) + 1) / 2;
        sent = 0;
        frame_open_q <= 1;
      end
      if (in_rec) begin
        sent++;
      end
      if (in_eof || in_cut) begin
        ended_beats = (sent + 1) / 2;
        frame_beats_q.push_back(ended_beats);
        frame_open_q <= 0;
        ended_beats_q <= ended_beats_q + longint'(ended_beats);
        frame_end_q.push_back(ended_beats_q + longint'(ended_beats));
        sent_frames_q <= sent_frames_q + 1;
      end
      if (wb_fc_closed && (frame_end_q.size() != 0)) begin
        void'(frame_end_q.pop_front());
      end
      wb_open_q <= in_rec ? !eng_wb_rec.eof : (in_cut ? 1'b0 : wb_open_q);

      // a cut frame never writes the beats past its last record
      if (in_cut) begin
        for (int beat = (sent + 1) / 2; beat < region; beat++) begin
          if (beat_q.exists(base + BEAT_W'(beat)) && (beat_q[base+BEAT_W'(beat)] == BEAT_READ)) begin
            beat_q.delete(base + BEAT_W'(beat));
          end
        end
      end

      // W beats leave the buffer in frame order
      if (w_fire) begin
        done++;
      end
      while ((frame_beats_q.size() != 0) && (done >= frame_beats_q[0])) begin
        done -= frame_beats_q[0];
        void'(frame_beats_q.pop_front());
      end
      wout_done_q <= done;
      aw_total_q <= aw_total;
      wb_sent_q <= sent;
      wb_base_q <= base;
      wb_region_q <= region;
    end
  end
  /* verilator lint_on BLKSEQ */

  // every beat is read once per frame and only once the last write of it is acknowledged
  assert property (@(posedge clk) disable iff (!rst_n) !read_clash)
  else $error("model beat read again before its last write was acknowledged");

  // every beat is written once, by the frame that read it
  assert property (@(posedge clk) disable iff (!rst_n) !write_clash)
  else $error("model beat written without a read of its frame, or twice");

  assert property (@(posedge clk) disable iff (!rst_n) buffer_frames <= 2)
  else $error("more than two frames hold records in the writeback buffer");

  logic unused_fields;
  assign unused_fields = ^{m_axi_model_araddr[5:0], m_axi_model_awaddr[5:0], eng_wb_rec, in_snap,
                          fc_fetch_snap};

endmodule

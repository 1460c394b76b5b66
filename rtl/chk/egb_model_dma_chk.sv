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
    input logic                          eng_wb_valid,
    input egb_wb_rec_t                   eng_wb_rec,
    input egb_snap_t  [             1:0] eng_snap
);

  localparam int unsigned BEAT_W = MODEL_ADDR_W - 6;

  typedef logic [BEAT_W-1:0] beat_t;

  typedef enum logic [1:0] {
    BEAT_READ,
    BEAT_WRITTEN
  } beat_state_e;

  typedef struct {
    beat_t first;
    int    beats;
  } burst_t;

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
    end else begin
      automatic int sent = wb_sent_q;
      automatic int done = wout_done_q;
      automatic beat_t base = wb_base_q;
      automatic int region = wb_region_q;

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
        aw_queue.push_back('{first: m_axi_model_awaddr[MODEL_ADDR_W-1:6],
                             beats: int'(m_axi_model_awlen) + 1});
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
        frame_beats_q.push_back((sent + 1) / 2);
        frame_open_q <= 0;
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
  assign unused_fields = ^{m_axi_model_araddr[5:0], m_axi_model_awaddr[5:0], eng_wb_rec, in_snap};

endmodule

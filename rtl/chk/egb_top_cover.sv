// the covers sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
// the covers read a few fields of the structures they take
/* verilator lint_off UNUSEDSIGNAL */
module egb_top_cover
  import egb_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input egb_events_t                 regs_events,
    input logic                        irq,
    input egb_snap_t       [      1:0] fc_snap,
    input logic                        fc_eng_valid,
    input logic                        fc_eng_ready,
    input egb_pix_t                    fc_eng_pix,
    input logic                        fc_out_valid,
    input logic                        fc_out_ready,
    input egb_pix_t                    fc_out_pix,
    input logic                        out_video_valid,
    input logic                        out_video_tuser,
    input logic                        m_axis_video_tready,
    input logic                        fc_fetch_start,
    input egb_snap_t                   fc_fetch_snap,
    input logic                        fetch_eng_valid,
    input logic                        fetch_eng_ready,
    input egb_fetch_rec_t              fetch_eng_rec,
    input egb_fence_t                  wb_fetch_fence,
    input logic                        wb_fc_line_valid,
    input egb_line_done_t              wb_fc_line,
    input logic                        m_axi_model_arvalid,
    input logic                        m_axi_model_arready,
    input logic [MODEL_ADDR_W-1:0] m_axi_model_araddr,
    input logic            [      7:0] m_axi_model_arlen,
    input logic                        m_axi_model_rvalid,
    input logic                        m_axi_model_rready,
    input logic            [      1:0] m_axi_model_rresp,
    input logic                        m_axi_model_awvalid,
    input logic                        m_axi_model_awready,
    input logic [MODEL_ADDR_W-1:0] m_axi_model_awaddr,
    input logic            [      7:0] m_axi_model_awlen,
    input logic                        m_axi_model_wvalid,
    input logic                        m_axi_model_wready,
    input logic [MODEL_DATA_W/8-1:0] m_axi_model_wstrb,
    input logic                        m_axi_model_wlast,
    input logic                        m_axi_model_bvalid,
    input logic                        m_axi_model_bready,
    input logic            [      1:0] m_axi_model_bresp,
    input logic                        m_axi_mask_bvalid,
    input logic                        m_axi_mask_bready,
    input logic            [      1:0] m_axi_mask_bresp
);

  localparam int unsigned ADDR_W = MODEL_ADDR_W;
  localparam int unsigned STRB_W = MODEL_DATA_W / 8;
  localparam int unsigned PAGE_W = $clog2(BOUNDARY_BYTES);
  localparam int unsigned BEAT_SHIFT = $clog2(MODEL_BEAT_BYTES);
  localparam int unsigned REC_SHIFT = $clog2(REC_BYTES);
  localparam logic [STRB_W-1:0] HALF_STRB = {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}};

  logic eng_handshake;
  logic out_handshake;
  logic ar_handshake;
  logic aw_handshake;
  logic w_handshake;

  assign eng_handshake = fc_eng_valid && fc_eng_ready;
  assign out_handshake = fc_out_valid && fc_out_ready;
  assign ar_handshake = m_axi_model_arvalid && m_axi_model_arready;
  assign aw_handshake = m_axi_model_awvalid && m_axi_model_awready;
  assign w_handshake = m_axi_model_wvalid && m_axi_model_wready;

  // last pixel toward the engine
  logic               eng_pixel_q;
  logic               eng_eol_q;
  logic [COORD_W-1:0] eng_x_q;
  logic [  COORD_W:0] eng_x_next;
  logic [COORD_W-1:0] eng_width;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_pixel_q <= 1'b0;
      eng_eol_q   <= 1'b0;
      eng_x_q     <= '0;
    end else if (eng_handshake) begin
      eng_pixel_q <= !fc_eng_pix.cut;
      eng_eol_q   <= fc_eng_pix.eol;
      eng_x_q     <= fc_eng_pix.x;
    end
  end

  // the cut frame's snapshot stays in place until the frame after next
  assign eng_width  = fc_snap[fc_eng_pix.parity].cfg.width;
  assign eng_x_next = {1'b0, eng_x_q} + (COORD_W + 1)'(2);

  // last pixel toward the output stage
  logic out_pixel_q;
  logic out_eol_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pixel_q <= 1'b0;
      out_eol_q   <= 1'b0;
    end else if (out_handshake) begin
      out_pixel_q <= !fc_out_pix.cut;
      out_eol_q   <= fc_out_pix.eol;
    end
  end

  // fetched frame and its next line boundary
  logic [FRAME_SEQ_W-1:0] fetch_seq_q;
  logic                   first_read_q;
  logic                   held_q;
  logic [     ADDR_W-1:0] line_bytes_q;
  logic [     ADDR_W-1:0] boundary_q;
  logic [     ADDR_W-1:0] start_line_bytes;
  logic [     ADDR_W-1:0] ar_end;
  logic [FRAME_SEQ_W-1:0] fence_behind;
  logic                   fence_on_previous;

  assign start_line_bytes = (ADDR_W'(fc_fetch_snap.cfg.width) + 1'b1) >> 1 << REC_SHIFT;
  assign ar_end = m_axi_model_araddr + (ADDR_W'(m_axi_model_arlen) + 1'b1 << BEAT_SHIFT);
  assign fence_behind = fetch_seq_q - wb_fetch_fence.seq;
  assign fence_on_previous = fence_behind == FRAME_SEQ_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_seq_q  <= '0;
      first_read_q <= 1'b0;
      held_q       <= 1'b0;
      line_bytes_q <= '0;
      boundary_q   <= '0;
    end else if (fc_fetch_start) begin
      fetch_seq_q  <= fc_fetch_snap.seq;
      first_read_q <= 1'b1;
      held_q       <= 1'b0;
      line_bytes_q <= start_line_bytes;
      boundary_q   <= fc_fetch_snap.cfg.model_base + start_line_bytes;
    end else begin
      if (ar_handshake) begin
        first_read_q <= 1'b0;
      end
      if (first_read_q && fence_on_previous && !wb_fetch_fence.closed) begin
        held_q <= 1'b1;
      end
      if (ar_handshake && (boundary_q <= ar_end)) begin
        boundary_q <= boundary_q + line_bytes_q;
      end
    end
  end

  // page ends of bursts
  logic [PAGE_W:0] ar_page_end;
  logic [PAGE_W:0] aw_page_end;

  assign ar_page_end = {1'b0, m_axi_model_araddr[PAGE_W-1:0]} +
      ((PAGE_W + 1)'(m_axi_model_arlen) + 1'b1 << BEAT_SHIFT);
  assign aw_page_end = {1'b0, m_axi_model_awaddr[PAGE_W-1:0]} +
      ((PAGE_W + 1)'(m_axi_model_awlen) + 1'b1 << BEAT_SHIFT);

  // cuts of model frames
  cover_cut_line_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_handshake && fc_eng_pix.cut && eng_pixel_q && eng_eol_q);

  cover_cut_first_pixel :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_handshake && fc_eng_pix.cut && eng_pixel_q && !eng_eol_q && (eng_x_q == '0));

  cover_cut_mid_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_handshake && fc_eng_pix.cut && eng_pixel_q && !eng_eol_q && (eng_x_q != '0) &&
      (eng_x_next < {1'b0, eng_width}));

  cover_cut_line_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_handshake && fc_eng_pix.cut && eng_pixel_q && !eng_eol_q &&
      (eng_x_next == {1'b0, eng_width}));

  // bypass frames
  cover_bypass_frame :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_handshake && fc_out_pix.sof && !fc_out_pix.cut);

  cover_bypass_output :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_video_valid && m_axis_video_tready && out_video_tuser);

  cover_bypass_padding :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_handshake && fc_out_pix.pad && !fc_out_pix.cut);

  cover_bypass_cut_mid_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_handshake && fc_out_pix.cut && out_pixel_q && !out_eol_q);

  // interrupt causes
  cover_event_frame_start :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.frame_start);

  cover_event_frame_done :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.frame_done);

  cover_event_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.overflow);

  cover_event_short_line :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.short_line);

  cover_event_long_line :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.long_line);

  cover_event_extra_line :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.extra_line);

  cover_event_cut_frame :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.cut_frame);

  cover_event_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.read_error);

  cover_event_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.write_error);

  cover_event_mask_error :
  cover property (@(posedge clk) disable iff (!rst_n) regs_events.mask_error);

  cover_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  // padding and initialization
  cover_padding_pixel :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_handshake && fc_eng_pix.pad && !fc_eng_pix.cut);

  cover_initialized_pixel :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_handshake && fc_eng_pix.init && !fc_eng_pix.pad && !fc_eng_pix.cut);

  cover_read_error_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      fetch_eng_valid && fetch_eng_ready && fetch_eng_rec.err);

  cover_line_done_error :
  cover property (@(posedge clk) disable iff (!rst_n) wb_fc_line_valid && wb_fc_line.error);

  // memory errors
  cover_read_error_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_rvalid && m_axi_model_rready && m_axi_model_rresp[1]);

  cover_write_error_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_bvalid && m_axi_model_bready && m_axi_model_bresp[1]);

  cover_mask_error_response :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_mask_bvalid && m_axi_mask_bready && m_axi_mask_bresp[1]);

  // line fence
  cover_fence_held_closure :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_handshake && first_read_q && held_q && fence_on_previous && wb_fetch_fence.closed);

  cover_fence_read_behind_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_handshake && fence_on_previous && wb_fetch_fence.open && !wb_fetch_fence.closed);

  // bursts
  cover_read_burst_page_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_handshake && (m_axi_model_arlen != 8'(BURST_MAX_BEATS - 1)) &&
      (ar_page_end == (PAGE_W + 1)'(BOUNDARY_BYTES)));

  cover_write_burst_page_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      aw_handshake && (m_axi_model_awlen != 8'(BURST_MAX_BEATS - 1)) &&
      (aw_page_end == (PAGE_W + 1)'(BOUNDARY_BYTES)));

  cover_read_burst_straddles_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_handshake && (m_axi_model_araddr < boundary_q) && (boundary_q < ar_end));

  cover_write_half_beat :
  cover property (@(posedge clk) disable iff (!rst_n)
      w_handshake && m_axi_model_wlast && (m_axi_model_wstrb == HALF_STRB));

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind egb_top egb_top_cover u_top_cover (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .regs_events        (regs_events),
    .irq                (irq),
    .fc_snap            (fc_snap),
    .fc_eng_valid       (fc_eng_valid),
    .fc_eng_ready       (fc_eng_ready),
    .fc_eng_pix         (fc_eng_pix),
    .fc_out_valid       (fc_out_valid),
    .fc_out_ready       (fc_out_ready),
    .fc_out_pix         (fc_out_pix),
    .out_video_valid    (out_video_valid),
    .out_video_tuser    (out_video_tuser),
    .m_axis_video_tready(m_axis_video_tready),
    .fc_fetch_start     (fc_fetch_start),
    .fc_fetch_snap      (fc_fetch_snap),
    .fetch_eng_valid    (fetch_eng_valid),
    .fetch_eng_ready    (fetch_eng_ready),
    .fetch_eng_rec      (fetch_eng_rec),
    .wb_fetch_fence     (wb_fetch_fence),
    .wb_fc_line_valid   (wb_fc_line_valid),
    .wb_fc_line         (wb_fc_line),
    .m_axi_model_arvalid(m_axi_model_arvalid),
    .m_axi_model_arready(m_axi_model_arready),
    .m_axi_model_araddr (m_axi_model_araddr),
    .m_axi_model_arlen  (m_axi_model_arlen),
    .m_axi_model_rvalid (m_axi_model_rvalid),
    .m_axi_model_rready (m_axi_model_rready),
    .m_axi_model_rresp  (m_axi_model_rresp),
    .m_axi_model_awvalid(m_axi_model_awvalid),
    .m_axi_model_awready(m_axi_model_awready),
    .m_axi_model_awaddr (m_axi_model_awaddr),
    .m_axi_model_awlen  (m_axi_model_awlen),
    .m_axi_model_wvalid (m_axi_model_wvalid),
    .m_axi_model_wready (m_axi_model_wready),
    .m_axi_model_wstrb  (m_axi_model_wstrb),
    .m_axi_model_wlast  (m_axi_model_wlast),
    .m_axi_model_bvalid (m_axi_model_bvalid),
    .m_axi_model_bready (m_axi_model_bready),
    .m_axi_model_bresp  (m_axi_model_bresp),
    .m_axi_mask_bvalid  (m_axi_mask_bvalid),
    .m_axi_mask_bready  (m_axi_mask_bready),
    .m_axi_mask_bresp   (m_axi_mask_bresp)
);

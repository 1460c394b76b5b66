module egb_top
  import egb_pkg::*;
#(
    // MAX_WIDTH and HDR_LINES keep the names of the package constants they default to
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    parameter int unsigned FETCH_OUTSTANDING = 8,
    parameter int unsigned HDR_LINES = egb_pkg::HDR_LINES
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      s_axis_video_tvalid,
    output logic                      s_axis_video_tready,
    input  logic [   AXIS_DATA_W-1:0] s_axis_video_tdata,
    input  logic                      s_axis_video_tuser,
    input  logic                      s_axis_video_tlast,
    input  logic                      s_axis_short_tvalid,
    output logic                      s_axis_short_tready,
    input  logic [   AXIS_DATA_W-1:0] s_axis_short_tdata,
    input  logic                      s_axis_short_tuser,
    input  logic                      s_axis_short_tlast,
    output logic                      m_axis_video_tvalid,
    input  logic                      m_axis_video_tready,
    output logic [   AXIS_DATA_W-1:0] m_axis_video_tdata,
    output logic                      m_axis_video_tuser,
    output logic                      m_axis_video_tlast,
    output logic                      m_axi_model_awvalid,
    input  logic                      m_axi_model_awready,
    output logic [    MODEL_ID_W-1:0] m_axi_model_awid,
    output logic [  MODEL_ADDR_W-1:0] m_axi_model_awaddr,
    output logic [               7:0] m_axi_model_awlen,
    output logic [               2:0] m_axi_model_awsize,
    output logic [               1:0] m_axi_model_awburst,
    output logic                      m_axi_model_awlock,
    output logic [               3:0] m_axi_model_awcache,
    output logic [               2:0] m_axi_model_awprot,
    output logic [               3:0] m_axi_model_awqos,
    output logic                      m_axi_model_wvalid,
    input  logic                      m_axi_model_wready,
    output logic [  MODEL_DATA_W-1:0] m_axi_model_wdata,
    output logic [MODEL_DATA_W/8-1:0] m_axi_model_wstrb,
    output logic                      m_axi_model_wlast,
    input  logic                      m_axi_model_bvalid,
    output logic                      m_axi_model_bready,
    input  logic [    MODEL_ID_W-1:0] m_axi_model_bid,
    input  logic [               1:0] m_axi_model_bresp,
    output logic                      m_axi_model_arvalid,
    input  logic                      m_axi_model_arready,
    output logic [    MODEL_ID_W-1:0] m_axi_model_arid,
    output logic [  MODEL_ADDR_W-1:0] m_axi_model_araddr,
    output logic [               7:0] m_axi_model_arlen,
    output logic [               2:0] m_axi_model_arsize,
    output logic [               1:0] m_axi_model_arburst,
    output logic                      m_axi_model_arlock,
    output logic [               3:0] m_axi_model_arcache,
    output logic [               2:0] m_axi_model_arprot,
    output logic [               3:0] m_axi_model_arqos,
    input  logic                      m_axi_model_rvalid,
    output logic                      m_axi_model_rready,
    input  logic [    MODEL_ID_W-1:0] m_axi_model_rid,
    input  logic [  MODEL_DATA_W-1:0] m_axi_model_rdata,
    input  logic [               1:0] m_axi_model_rresp,
    input  logic                      m_axi_model_rlast,
    output logic                      m_axi_mask_awvalid,
    input  logic                      m_axi_mask_awready,
    output logic [     MASK_ID_W-1:0] m_axi_mask_awid,
    output logic [   MASK_ADDR_W-1:0] m_axi_mask_awaddr,
    output logic [               7:0] m_axi_mask_awlen,
    output logic [               2:0] m_axi_mask_awsize,
    output logic [               1:0] m_axi_mask_awburst,
    output logic                      m_axi_mask_awlock,
    output logic [               3:0] m_axi_mask_awcache,
    output logic [               2:0] m_axi_mask_awprot,
    output logic [               3:0] m_axi_mask_awqos,
    output logic                      m_axi_mask_wvalid,
    input  logic                      m_axi_mask_wready,
    output logic [   MASK_DATA_W-1:0] m_axi_mask_wdata,
    output logic [ MASK_DATA_W/8-1:0] m_axi_mask_wstrb,
    output logic                      m_axi_mask_wlast,
    input  logic                      m_axi_mask_bvalid,
    output logic                      m_axi_mask_bready,
    input  logic [     MASK_ID_W-1:0] m_axi_mask_bid,
    input  logic [               1:0] m_axi_mask_bresp,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [    APB_ADDR_W-1:0] apb_paddr,
    input  logic [    APB_DATA_W-1:0] apb_pwdata,
    input  logic [  APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic [    APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      irq
);

  localparam int unsigned OUT_CREDITS = 64;
  localparam int unsigned WB_CREDITS = 64;

  logic rst_sync_n;

  // register file
  logic fc_regs_commit;
  egb_cfg_t regs_cfg;
  egb_hdr_cfg_t regs_hdr_cfg;
  logic regs_hold;
  egb_events_t regs_events;
  logic [GAIN_W-1:0] trk_regs_gain;

  // hdr merge
  logic hdr_fc_valid;
  logic [AXIS_DATA_W-1:0] hdr_fc_data;
  logic hdr_fc_user;
  logic hdr_fc_last;
  logic hdr_fc_merged;
  logic hdr_fc_sof_held;
  egb_hdr_events_t hdr_regs_events;
  // the merge does not wait for it, only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic fc_hdr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // frame controller
  egb_snap_t [1:0] fc_snap;
  logic fc_eng_valid;
  logic fc_eng_ready;
  egb_pix_t fc_eng_pix;
  logic fc_eng_map_init;
  logic fc_eng_map_valid;
  logic fc_eng_map_invalidate;
  logic [COORD_W-1:0] fc_eng_map_line;
  logic fc_eng_map_line_init;
  logic eng_fc_skid_empty;
  logic fc_fetch_start;
  egb_snap_t fc_fetch_snap;
  logic fc_fetch_prev_cut;
  logic fc_out_valid;
  logic fc_out_ready;
  egb_pix_t fc_out_pix;
  logic fc_regs_overflow;
  logic fc_regs_short_line;
  logic fc_regs_long_line;
  logic fc_regs_extra_line;
  logic fc_regs_cut_frame;
  logic fc_regs_frame_start;
  logic fc_regs_frame_done;

  // fetch
  logic fetch_fc_idle;
  logic fetch_eng_valid;
  logic fetch_eng_ready;
  egb_fetch_rec_t fetch_eng_rec;

  // engine
  logic eng_fetch_cut;
  logic eng_wb_valid;
  egb_wb_rec_t eng_wb_rec;
  logic eng_out_valid;
  egb_result_t eng_out_result;
  logic eng_trk_valid;
  egb_track_sample_t eng_trk_sample;
  egb_snap_t [1:0] eng_snap;
  logic eng_fc_idle;
  logic eng_fc_sof;
  logic eng_regs_read_error;

  // tracker
  egb_gain_t trk_eng_gain;
  logic trk_eng_ready;

  // writeback
  logic wb_eng_credit;
  egb_fence_t wb_fetch_fence;
  logic wb_fc_line_valid;
  egb_line_done_t wb_fc_line;
  logic wb_regs_write_error;

  // output stage and blender
  logic out_video_valid;
  logic [AXIS_DATA_W-1:0] out_video_tdata;
  logic out_video_tuser;
  logic out_video_tlast;
  logic out_eof;
  logic out_idle;
  logic denoise_video_valid;
  logic [AXIS_DATA_W-1:0] denoise_video_tdata;
  logic denoise_video_tuser;
  logic denoise_video_tlast;
  logic denoise_fc_eof;
  logic denoise_idle;
  logic out_fc_idle;
  logic out_fc_eof;

  // mask chain
  logic fork_eng_credit;
  logic fork_shadow_valid;
  logic shadow_fork_ready;
  egb_result_t fork_shadow_result;
  logic shadow_morph_valid;
  logic morph_shadow_ready;
  egb_class_t shadow_morph_pix;
  logic fork_denoise_valid;
  logic denoise_fork_ready;
  egb_result_t fork_denoise_result;
  logic morph_mask_valid;
  logic mask_morph_ready;
  egb_mask_pix_t morph_mask_pix;
  logic mask_stats_valid;
  logic stats_mask_ready;
  egb_mask_pix_t mask_stats_pix;
  logic mask_denoise_valid;
  logic denoise_mask_ready;
  egb_mask_pix_t mask_denoise_pix;
  logic stats_gate_start;
  logic denoise_gate_start;
  logic wb_stats_closed;
  logic stats_fc_closed;
  logic stats_regs_zone_valid;
  logic [ZONES-1:0][31:0] stats_regs_zone_count;
  logic [31:0] stats_regs_zone_frame;
  logic stats_regs_mask_error;

  egb_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // events
  always_comb begin
    regs_events = '0;
    regs_events.frame_start = fc_regs_frame_start;
    regs_events.frame_done = fc_regs_frame_done;
    regs_events.overflow = fc_regs_overflow;
    regs_events.short_line = fc_regs_short_line;
    regs_events.long_line = fc_regs_long_line;
    regs_events.extra_line = fc_regs_extra_line;
    regs_events.cut_frame = fc_regs_cut_frame;
    regs_events.read_error = eng_regs_read_error;
    regs_events.write_error = wb_regs_write_error;
    regs_events.mask_error = stats_regs_mask_error;
    regs_events.hdr = hdr_regs_events;
  end

  egb_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .fc_regs_commit       (fc_regs_commit),
      .regs_cfg             (regs_cfg),
      .regs_hdr_cfg         (regs_hdr_cfg),
      .regs_hold            (regs_hold),
      .regs_events          (regs_events),
      .trk_regs_gain        (trk_regs_gain),
      .stats_regs_zone_valid(stats_regs_zone_valid),
      .stats_regs_zone_count(stats_regs_zone_count),
      .stats_regs_zone_frame(stats_regs_zone_frame)
  );

  // merged stream, or the long stream as it came with HDR off
  egb_hdr #(
      .MAX_WIDTH(MAX_WIDTH),
      .HDR_LINES(HDR_LINES)
  ) u_hdr (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axis_video_tvalid(s_axis_video_tvalid),
      .s_axis_video_tready(s_axis_video_tready),
      .s_axis_video_tdata (s_axis_video_tdata),
      .s_axis_video_tuser (s_axis_video_tuser),
      .s_axis_video_tlast (s_axis_video_tlast),
      .s_axis_short_tvalid(s_axis_short_tvalid),
      .s_axis_short_tready(s_axis_short_tready),
      .s_axis_short_tdata (s_axis_short_tdata),
      .s_axis_short_tuser (s_axis_short_tuser),
      .s_axis_short_tlast (s_axis_short_tlast),
      .regs_hdr_cfg       (regs_hdr_cfg),
      .regs_hold          (regs_hold),
      .hdr_fc_valid       (hdr_fc_valid),
      .hdr_fc_data        (hdr_fc_data),
      .hdr_fc_user        (hdr_fc_user),
      .hdr_fc_last        (hdr_fc_last),
      .hdr_fc_merged      (hdr_fc_merged),
      .hdr_fc_sof_held    (hdr_fc_sof_held),
      .hdr_regs_events    (hdr_regs_events)
  );

  egb_frame_ctrl u_frame_ctrl (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .s_axis_video_tvalid  (hdr_fc_valid),
      .s_axis_video_tready  (fc_hdr_ready),
      .s_axis_video_tdata   (hdr_fc_data),
      .s_axis_video_tuser   (hdr_fc_user),
      .s_axis_video_tlast   (hdr_fc_last),
      .hdr_fc_merged        (hdr_fc_merged),
      .hdr_fc_sof_held      (hdr_fc_sof_held),
      .fc_regs_commit       (fc_regs_commit),
      .regs_cfg             (regs_cfg),
      .fc_snap              (fc_snap),
      .fc_eng_valid         (fc_eng_valid),
      .fc_eng_ready         (fc_eng_ready),
      .fc_eng_pix           (fc_eng_pix),
      .fc_eng_map_init      (fc_eng_map_init),
      .fc_eng_map_valid     (fc_eng_map_valid),
      .fc_eng_map_invalidate(fc_eng_map_invalidate),
      .fc_eng_map_line      (fc_eng_map_line),
      .fc_eng_map_line_init (fc_eng_map_line_init),
      .eng_fc_skid_empty    (eng_fc_skid_empty),
      .fc_fetch_start       (fc_fetch_start),
      .fc_fetch_snap        (fc_fetch_snap),
      .fc_fetch_prev_cut    (fc_fetch_prev_cut),
      .fetch_fc_idle        (fetch_fc_idle),
      .wb_fc_line_valid     (wb_fc_line_valid),
      .wb_fc_line           (wb_fc_line),
      .wb_fc_closed         (stats_fc_closed),
      .fc_out_valid         (fc_out_valid),
      .fc_out_ready         (fc_out_ready),
      .fc_out_pix           (fc_out_pix),
      .out_fc_idle          (out_fc_idle),
      .eng_fc_idle          (eng_fc_idle),
      .eng_fc_sof           (eng_fc_sof),
      .out_fc_eof           (out_fc_eof),
      .stats_gate_start     (stats_gate_start),
      .denoise_gate_start   (denoise_gate_start),
      .fc_regs_overflow     (fc_regs_overflow),
      .fc_regs_short_line   (fc_regs_short_line),
      .fc_regs_long_line    (fc_regs_long_line),
      .fc_regs_extra_line   (fc_regs_extra_line),
      .fc_regs_cut_frame    (fc_regs_cut_frame),
      .fc_regs_frame_start  (fc_regs_frame_start),
      .fc_regs_frame_done   (fc_regs_frame_done)
  );

  egb_fetch #(
      .MAX_WIDTH        (MAX_WIDTH),
      .FETCH_OUTSTANDING(FETCH_OUTSTANDING)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .fc_fetch_start     (fc_fetch_start),
      .fc_fetch_snap      (fc_fetch_snap),
      .fc_fetch_prev_cut  (fc_fetch_prev_cut),
      .fetch_fc_idle      (fetch_fc_idle),
      .fetch_eng_valid    (fetch_eng_valid),
      .fetch_eng_ready    (fetch_eng_ready),
      .fetch_eng_rec      (fetch_eng_rec),
      .eng_fetch_cut      (eng_fetch_cut),
      .wb_fetch_fence     (wb_fetch_fence),
      .m_axi_model_arvalid(m_axi_model_arvalid),
      .m_axi_model_arready(m_axi_model_arready),
      .m_axi_model_arid   (m_axi_model_arid),
      .m_axi_model_araddr (m_axi_model_araddr),
      .m_axi_model_arlen  (m_axi_model_arlen),
      .m_axi_model_arsize (m_axi_model_arsize),
      .m_axi_model_arburst(m_axi_model_arburst),
      .m_axi_model_arlock (m_axi_model_arlock),
      .m_axi_model_arcache(m_axi_model_arcache),
      .m_axi_model_arprot (m_axi_model_arprot),
      .m_axi_model_arqos  (m_axi_model_arqos),
      .m_axi_model_rvalid (m_axi_model_rvalid),
      .m_axi_model_rready (m_axi_model_rready),
      .m_axi_model_rid    (m_axi_model_rid),
      .m_axi_model_rdata  (m_axi_model_rdata),
      .m_axi_model_rresp  (m_axi_model_rresp),
      .m_axi_model_rlast  (m_axi_model_rlast)
  );

  egb_engine #(
      .WB_CREDITS (WB_CREDITS),
      .OUT_CREDITS(OUT_CREDITS)
  ) u_engine (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .fc_eng_valid         (fc_eng_valid),
      .fc_eng_ready         (fc_eng_ready),
      .fc_eng_pix           (fc_eng_pix),
      .fc_eng_map_init      (fc_eng_map_init),
      .fc_eng_map_valid     (fc_eng_map_valid),
      .fc_eng_map_invalidate(fc_eng_map_invalidate),
      .fc_eng_map_line      (fc_eng_map_line),
      .fc_eng_map_line_init (fc_eng_map_line_init),
      .eng_fc_skid_empty    (eng_fc_skid_empty),
      .fc_snap              (fc_snap),
      .fetch_eng_valid      (fetch_eng_valid),
      .fetch_eng_ready      (fetch_eng_ready),
      .fetch_eng_rec        (fetch_eng_rec),
      .eng_fetch_cut        (eng_fetch_cut),
      .eng_wb_valid         (eng_wb_valid),
      .eng_wb_rec           (eng_wb_rec),
      .wb_eng_credit        (wb_eng_credit),
      .eng_out_valid        (eng_out_valid),
      .eng_out_result       (eng_out_result),
      .out_eng_credit       (fork_eng_credit),
      .eng_trk_valid        (eng_trk_valid),
      .eng_trk_sample       (eng_trk_sample),
      .trk_eng_gain         (trk_eng_gain),
      .trk_eng_ready        (trk_eng_ready),
      .eng_snap             (eng_snap),
      .eng_fc_idle          (eng_fc_idle),
      .eng_fc_sof           (eng_fc_sof),
      .eng_regs_read_error  (eng_regs_read_error)
  );

  egb_tracker u_tracker (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .eng_trk_valid (eng_trk_valid),
      .eng_trk_sample(eng_trk_sample),
      .eng_snap      (eng_snap),
      .trk_eng_gain  (trk_eng_gain),
      .trk_eng_ready (trk_eng_ready),
      .trk_regs_gain (trk_regs_gain)
  );

  egb_writeback #(
      .WB_CREDITS(WB_CREDITS)
  ) u_writeback (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .eng_wb_valid       (eng_wb_valid),
      .eng_wb_rec         (eng_wb_rec),
      .wb_eng_credit      (wb_eng_credit),
      .eng_snap           (eng_snap),
      .wb_fetch_fence     (wb_fetch_fence),
      .wb_fc_line_valid   (wb_fc_line_valid),
      .wb_fc_line         (wb_fc_line),
      .wb_fc_closed       (wb_stats_closed),
      .wb_regs_write_error(wb_regs_write_error),
      .m_axi_model_awvalid(m_axi_model_awvalid),
      .m_axi_model_awready(m_axi_model_awready),
      .m_axi_model_awid   (m_axi_model_awid),
      .m_axi_model_awaddr (m_axi_model_awaddr),
      .m_axi_model_awlen  (m_axi_model_awlen),
      .m_axi_model_awsize (m_axi_model_awsize),
      .m_axi_model_awburst(m_axi_model_awburst),
      .m_axi_model_awlock (m_axi_model_awlock),
      .m_axi_model_awcache(m_axi_model_awcache),
      .m_axi_model_awprot (m_axi_model_awprot),
      .m_axi_model_awqos  (m_axi_model_awqos),
      .m_axi_model_wvalid (m_axi_model_wvalid),
      .m_axi_model_wready (m_axi_model_wready),
      .m_axi_model_wdata  (m_axi_model_wdata),
      .m_axi_model_wstrb  (m_axi_model_wstrb),
      .m_axi_model_wlast  (m_axi_model_wlast),
      .m_axi_model_bvalid (m_axi_model_bvalid),
      .m_axi_model_bready (m_axi_model_bready),
      .m_axi_model_bid    (m_axi_model_bid),
      .m_axi_model_bresp  (m_axi_model_bresp)
  );

  // bypass frames
  egb_out u_out (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .fc_out_valid       (fc_out_valid),
      .fc_out_ready       (fc_out_ready),
      .fc_out_pix         (fc_out_pix),
      .m_axis_video_tvalid(out_video_valid),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (out_video_tdata),
      .m_axis_video_tuser (out_video_tuser),
      .m_axis_video_tlast (out_video_tlast),
      .out_fc_idle        (out_idle),
      .out_fc_eof         (out_eof)
  );

  // mask chain
  egb_stats_fork #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_stats_fork (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .eng_out_valid      (eng_out_valid),
      .eng_out_result     (eng_out_result),
      .fork_eng_credit    (fork_eng_credit),
      .fork_shadow_valid  (fork_shadow_valid),
      .shadow_fork_ready  (shadow_fork_ready),
      .fork_shadow_result (fork_shadow_result),
      .fork_denoise_valid (fork_denoise_valid),
      .denoise_fork_ready (denoise_fork_ready),
      .fork_denoise_result(fork_denoise_result)
  );

  egb_shadow #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_shadow (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .res_shadow_valid  (fork_shadow_valid),
      .shadow_res_ready  (shadow_fork_ready),
      .res_shadow_result (fork_shadow_result),
      .eng_snap          (eng_snap),
      .shadow_morph_valid(shadow_morph_valid),
      .morph_shadow_ready(morph_shadow_ready),
      .shadow_morph_pix  (shadow_morph_pix),
      /* verilator lint_off PINCONNECTEMPTY */
      .shadow_idle       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  egb_morph #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_morph (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .cls_morph_valid  (shadow_morph_valid),
      .morph_cls_ready  (morph_shadow_ready),
      .cls_morph_pix    (shadow_morph_pix),
      .eng_snap         (eng_snap),
      .morph_stats_valid(morph_mask_valid),
      .stats_morph_ready(mask_morph_ready),
      .morph_stats_pix  (morph_mask_pix),
      /* verilator lint_off PINCONNECTEMPTY */
      .morph_idle       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // clean classes to the statistics and the blender
  egb_mask_fork u_mask_fork (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .morph_mask_valid  (morph_mask_valid),
      .mask_morph_ready  (mask_morph_ready),
      .morph_mask_pix    (morph_mask_pix),
      .mask_stats_valid  (mask_stats_valid),
      .stats_mask_ready  (stats_mask_ready),
      .mask_stats_pix    (mask_stats_pix),
      .mask_denoise_valid(mask_denoise_valid),
      .denoise_mask_ready(denoise_mask_ready),
      .mask_denoise_pix  (mask_denoise_pix)
  );

  egb_stats #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_stats (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .morph_stats_valid    (mask_stats_valid),
      .stats_morph_ready    (stats_mask_ready),
      .morph_stats_pix      (mask_stats_pix),
      .eng_snap             (eng_snap),
      .m_axi_mask_awvalid   (m_axi_mask_awvalid),
      .m_axi_mask_awready   (m_axi_mask_awready),
      .m_axi_mask_awid      (m_axi_mask_awid),
      .m_axi_mask_awaddr    (m_axi_mask_awaddr),
      .m_axi_mask_awlen     (m_axi_mask_awlen),
      .m_axi_mask_awsize    (m_axi_mask_awsize),
      .m_axi_mask_awburst   (m_axi_mask_awburst),
      .m_axi_mask_awlock    (m_axi_mask_awlock),
      .m_axi_mask_awcache   (m_axi_mask_awcache),
      .m_axi_mask_awprot    (m_axi_mask_awprot),
      .m_axi_mask_awqos     (m_axi_mask_awqos),
      .m_axi_mask_wvalid    (m_axi_mask_wvalid),
      .m_axi_mask_wready    (m_axi_mask_wready),
      .m_axi_mask_wdata     (m_axi_mask_wdata),
      .m_axi_mask_wstrb     (m_axi_mask_wstrb),
      .m_axi_mask_wlast     (m_axi_mask_wlast),
      .m_axi_mask_bvalid    (m_axi_mask_bvalid),
      .m_axi_mask_bready    (m_axi_mask_bready),
      .m_axi_mask_bid       (m_axi_mask_bid),
      .m_axi_mask_bresp     (m_axi_mask_bresp),
      .stats_regs_zone_valid(stats_regs_zone_valid),
      .stats_regs_zone_count(stats_regs_zone_count),
      .stats_regs_zone_frame(stats_regs_zone_frame),
      .stats_regs_mask_error(stats_regs_mask_error),
      .stats_gate_start     (stats_gate_start),
      .wb_stats_closed      (wb_stats_closed),
      .stats_fc_closed      (stats_fc_closed)
  );

  egb_denoise #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_denoise (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .res_denoise_valid  (fork_denoise_valid),
      .denoise_res_ready  (denoise_fork_ready),
      .res_denoise_result (fork_denoise_result),
      .mask_denoise_valid (mask_denoise_valid),
      .denoise_mask_ready (denoise_mask_ready),
      .mask_denoise_pix   (mask_denoise_pix),
      .eng_snap           (eng_snap),
      .m_axis_video_tvalid(denoise_video_valid),
      .m_axis_video_tready(m_axis_video_tready),
      .m_axis_video_tdata (denoise_video_tdata),
      .m_axis_video_tuser (denoise_video_tuser),
      .m_axis_video_tlast (denoise_video_tlast),
      .denoise_fc_eof     (denoise_fc_eof),
      .denoise_idle       (denoise_idle),
      .denoise_gate_start (denoise_gate_start)
  );

  // output port, model frames from the blender and bypass frames from the output stage
  // The frame controller never lets the two overlap, so the port takes
  // whichever has a beat.
  assign m_axis_video_tvalid = out_video_valid || denoise_video_valid;
  assign m_axis_video_tdata = denoise_video_valid ? denoise_video_tdata : out_video_tdata;
  assign m_axis_video_tuser = denoise_video_valid ? denoise_video_tuser : out_video_tuser;
  assign m_axis_video_tlast = denoise_video_valid ? denoise_video_tlast : out_video_tlast;

  assign out_fc_eof = out_eof || denoise_fc_eof;
  assign out_fc_idle = out_idle && denoise_idle;

endmodule

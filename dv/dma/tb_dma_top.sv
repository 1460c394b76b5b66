module tb_dma_top
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 8
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // frame controller
    input  logic                      fc_fetch_start,
    input  logic                      fc_fetch_prev_cut,
    input  logic [       COORD_W-1:0] snap_width,
    input  logic [       COORD_W-1:0] snap_height,
    input  logic [  MODEL_ADDR_W-1:0] snap_base,
    input  logic [   FRAME_SEQ_W-1:0] snap_seq,
    input  logic                      snap_invalidate,
    input  logic                      snap_geom_change,
    output logic                      fetch_fc_idle,
    // engine
    output logic                      fetch_eng_valid,
    input  logic                      eng_fetch_ready,
    output logic                      fetch_eng_err,
    output logic [         REC_W-1:0] fetch_eng_data,
    input  logic                      eng_fetch_cut,
    input  logic                      eng_wb_valid,
    input  logic                      eng_wb_cut,
    input  logic                      eng_wb_sof,
    input  logic                      eng_wb_eol,
    input  logic                      eng_wb_eof,
    input  logic                      eng_wb_parity,
    input  logic [       COORD_W-1:0] eng_wb_line,
    input  logic [         REC_W-1:0] eng_wb_data,
    output logic                      wb_eng_credit,
    input  logic                      eng_snap_load,
    input  logic                      eng_snap_parity,
    input  logic [       COORD_W-1:0] eng_snap_width,
    input  logic [       COORD_W-1:0] eng_snap_height,
    input  logic [  MODEL_ADDR_W-1:0] eng_snap_base,
    input  logic [   FRAME_SEQ_W-1:0] eng_snap_seq,
    input  logic                      eng_snap_invalidate,
    input  logic                      eng_snap_geom_change,
    // fence and line completion
    output logic [   FRAME_SEQ_W-1:0] fence_seq,
    output logic                      fence_open,
    output logic [       COORD_W-1:0] fence_lines_done,
    output logic                      fence_closed,
    output logic                      wb_fc_line_valid,
    output logic [   FRAME_SEQ_W-1:0] line_seq,
    output logic [       COORD_W-1:0] line_line,
    output logic                      line_error,
    output logic                      wb_fc_closed,
    output logic                      ev_write_error,
    // model port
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
    input  logic                      m_axi_model_rlast
);

  egb_snap_t fc_fetch_snap;
  egb_snap_t [1:0] eng_snap;
  egb_fetch_rec_t fetch_eng_rec;
  egb_wb_rec_t eng_wb_rec;
  egb_fence_t wb_fetch_fence;
  egb_line_done_t wb_fc_line;

  // snapshots
  always_comb begin
    fc_fetch_snap = '0;
    fc_fetch_snap.cfg.width = snap_width;
    fc_fetch_snap.cfg.height = snap_height;
    fc_fetch_snap.cfg.model_base = snap_base;
    fc_fetch_snap.seq = snap_seq;
    fc_fetch_snap.invalidate = snap_invalidate;
    fc_fetch_snap.geom_change = snap_geom_change;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_snap[0] <= '0;
      eng_snap[1] <= '0;
    end else if (eng_snap_load) begin
      eng_snap[eng_snap_parity] <= '0;
      eng_snap[eng_snap_parity].cfg.width <= eng_snap_width;
      eng_snap[eng_snap_parity].cfg.height <= eng_snap_height;
      eng_snap[eng_snap_parity].cfg.model_base <= eng_snap_base;
      eng_snap[eng_snap_parity].seq <= eng_snap_seq;
      eng_snap[eng_snap_parity].invalidate <= eng_snap_invalidate;
      eng_snap[eng_snap_parity].geom_change <= eng_snap_geom_change;
    end
  end

  // records
  assign fetch_eng_err  = fetch_eng_rec.err;
  assign fetch_eng_data = fetch_eng_rec.rec;

  always_comb begin
    eng_wb_rec = '0;
    eng_wb_rec.cut = eng_wb_cut;
    eng_wb_rec.sof = eng_wb_sof;
    eng_wb_rec.eol = eng_wb_eol;
    eng_wb_rec.eof = eng_wb_eof;
    eng_wb_rec.parity = eng_wb_parity;
    eng_wb_rec.line = eng_wb_line;
    eng_wb_rec.rec = eng_wb_data;
  end

  assign fence_seq = wb_fetch_fence.seq;
  assign fence_open = wb_fetch_fence.open;
  assign fence_lines_done = wb_fetch_fence.lines_done;
  assign fence_closed = wb_fetch_fence.closed;
  assign line_seq = wb_fc_line.seq;
  assign line_line = wb_fc_line.line;
  assign line_error = wb_fc_line.error;

  // units under test
  egb_fetch #(
      .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
      .MAX_WIDTH(MAX_WIDTH)
  ) fetch (
      .clk(clk),
      .rst_n(rst_n),
      .fc_fetch_start(fc_fetch_start),
      .fc_fetch_snap(fc_fetch_snap),
      .fc_fetch_prev_cut(fc_fetch_prev_cut),
      .fetch_fc_idle(fetch_fc_idle),
      .fetch_eng_valid(fetch_eng_valid),
      .fetch_eng_ready(eng_fetch_ready),
      .fetch_eng_rec(fetch_eng_rec),
      .eng_fetch_cut(eng_fetch_cut),
      .wb_fetch_fence(wb_fetch_fence),
      .m_axi_model_arvalid(m_axi_model_arvalid),
      .m_axi_model_arready(m_axi_model_arready),
      .m_axi_model_arid(m_axi_model_arid),
      .m_axi_model_araddr(m_axi_model_araddr),
      .m_axi_model_arlen(m_axi_model_arlen),
      .m_axi_model_arsize(m_axi_model_arsize),
      .m_axi_model_arburst(m_axi_model_arburst),
      .m_axi_model_arlock(m_axi_model_arlock),
      .m_axi_model_arcache(m_axi_model_arcache),
      .m_axi_model_arprot(m_axi_model_arprot),
      .m_axi_model_arqos(m_axi_model_arqos),
      .m_axi_model_rvalid(m_axi_model_rvalid),
      .m_axi_model_rready(m_axi_model_rready),
      .m_axi_model_rid(m_axi_model_rid),
      .m_axi_model_rdata(m_axi_model_rdata),
      .m_axi_model_rresp(m_axi_model_rresp),
      .m_axi_model_rlast(m_axi_model_rlast)
  );

  egb_writeback writeback (
      .clk(clk),
      .rst_n(rst_n),
      .eng_wb_valid(eng_wb_valid),
      .eng_wb_rec(eng_wb_rec),
      .wb_eng_credit(wb_eng_credit),
      .eng_snap(eng_snap),
      .wb_fetch_fence(wb_fetch_fence),
      .wb_fc_line_valid(wb_fc_line_valid),
      .wb_fc_line(wb_fc_line),
      .wb_fc_closed(wb_fc_closed),
      .m_axi_model_awvalid(m_axi_model_awvalid),
      .m_axi_model_awready(m_axi_model_awready),
      .m_axi_model_awid(m_axi_model_awid),
      .m_axi_model_awaddr(m_axi_model_awaddr),
      .m_axi_model_awlen(m_axi_model_awlen),
      .m_axi_model_awsize(m_axi_model_awsize),
      .m_axi_model_awburst(m_axi_model_awburst),
      .m_axi_model_awlock(m_axi_model_awlock),
      .m_axi_model_awcache(m_axi_model_awcache),
      .m_axi_model_awprot(m_axi_model_awprot),
      .m_axi_model_awqos(m_axi_model_awqos),
      .m_axi_model_wvalid(m_axi_model_wvalid),
      .m_axi_model_wready(m_axi_model_wready),
      .m_axi_model_wdata(m_axi_model_wdata),
      .m_axi_model_wstrb(m_axi_model_wstrb),
      .m_axi_model_wlast(m_axi_model_wlast),
      .m_axi_model_bvalid(m_axi_model_bvalid),
      .m_axi_model_bready(m_axi_model_bready),
      .m_axi_model_bid(m_axi_model_bid),
      .m_axi_model_bresp(m_axi_model_bresp),
      .wb_regs_write_error(ev_write_error)
  );

endmodule

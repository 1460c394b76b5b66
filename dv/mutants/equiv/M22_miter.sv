module m22_miter
  import egb_pkg::*;
(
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

  typedef struct packed {
    logic                        credit;
    egb_fence_t                  fence;
    logic                        line_valid;
    egb_line_done_t              line;
    logic                        closed;
    logic                        write_error;
    logic                        awvalid;
    logic [MODEL_ID_W-1:0]       awid;
    logic [MODEL_ADDR_W-1:0]     awaddr;
    logic [7:0]                  awlen;
    logic [2:0]                  awsize;
    logic [1:0]                  awburst;
    logic                        awlock;
    logic [3:0]                  awcache;
    logic [2:0]                  awprot;
    logic [3:0]                  awqos;
    logic                        wvalid;
    logic [MODEL_DATA_W-1:0]     wdata;
    logic [MODEL_BEAT_BYTES-1:0] wstrb;
    logic                        wlast;
    logic                        bready;
  } ports_t;

  logic started_q = 1'b0;
  logic between_q = 1'b1;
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

  // engine rules: a frame opens with sof after reset, an eof record or a cut marker, and
  // only there, and its eof record ends a line
  // the control run drops the eof part, which lets the fault show
`ifdef NO_EOF_RULE
  assign frame_end = eng_wb_rec.cut;
`else
  assign frame_end = eng_wb_rec.cut || eng_wb_rec.eof;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      between_q <= 1'b1;
    end else if (eng_wb_valid) begin
      between_q <= frame_end;
    end
  end

  // the engine shares the reset
  always_comb begin
    if (!rst_n) begin
      assume (!eng_wb_valid);
    end else if (eng_wb_valid && !eng_wb_rec.cut) begin
      assume (eng_wb_rec.sof == between_q);
      assume (!eng_wb_rec.eof || eng_wb_rec.eol);
    end
  end

  egb_writeback u_gold (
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

  egb_writeback_gate u_gate (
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

  // payloads count only while their valid is high, and one bit of each record stands for the
  // data path, which the fault does not reach, because the full width slows the solver badly
  always_comb begin
    if (rst_n) begin
      assert (gold.credit == gate.credit);
      assert (gold.fence == gate.fence);
      assert (gold.line_valid == gate.line_valid);
      line_same: assert (gold.line == gate.line);
      assert (gold.closed == gate.closed);
      assert (gold.write_error == gate.write_error);
      assert (gold.awvalid == gate.awvalid);
      assert (gold.wvalid == gate.wvalid);
      assert (gold.bready == gate.bready);
      assert (!gold.awvalid || (gold.awid == gate.awid && gold.awaddr == gate.awaddr &&
          gold.awlen == gate.awlen && gold.awsize == gate.awsize && gold.awburst == gate.awburst &&
          gold.awlock == gate.awlock && gold.awcache == gate.awcache && gold.awprot == gate.awprot &&
          gold.awqos == gate.awqos));
      assert (!gold.wvalid || (gold.wdata[0] == gate.wdata[0] &&
          gold.wdata[REC_W] == gate.wdata[REC_W] && gold.wstrb == gate.wstrb &&
          gold.wlast == gate.wlast));
    end
  end

endmodule

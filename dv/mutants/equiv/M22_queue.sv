module m22_queue
  import egb_pkg::*;
#(
    parameter int unsigned WB_CREDITS = 64
) (
    input logic                                clk,
    input logic                                rst_in_n,
    input logic                                eng_wb_valid,
    input egb_wb_rec_t                         eng_wb_rec,
    input logic        [1:0][MODEL_ADDR_W-1:0] snap_base,
    input logic        [1:0][ FRAME_SEQ_W-1:0] snap_seq,
    input logic                                awready,
    input logic                                wready,
    input logic                                bvalid,
    input logic        [              1:0]     bresp
);

  localparam int unsigned CREDIT_W = $clog2(WB_CREDITS + 1);
  localparam int unsigned AWQ_DEPTH = 64;

  logic started_q = 1'b0;
  logic between_q;
  logic [CREDIT_W-1:0] credits_q;
  logic rst_n;
  logic credit;
  logic beat_occupied;
  egb_snap_t [1:0] eng_snap;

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

  // engine side of the interface
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      between_q <= 1'b1;
      credits_q <= CREDIT_W'(WB_CREDITS);
    end else begin
      credits_q <= credits_q - CREDIT_W'(eng_wb_valid) + CREDIT_W'(credit);
      if (eng_wb_valid) begin
        between_q <= eng_wb_rec.cut || eng_wb_rec.eof;
      end
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (!eng_wb_valid);
    end else if (eng_wb_valid) begin
      assume (credits_q != '0);
      if (!eng_wb_rec.cut) begin
        assume (eng_wb_rec.sof == between_q);
      end
    end
  end

  egb_writeback #(
      .WB_CREDITS(WB_CREDITS)
  ) u_writeback (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_wb_valid       (eng_wb_valid),
      .eng_wb_rec         (eng_wb_rec),
      .wb_eng_credit      (credit),
      .eng_snap           (eng_snap),
      .wb_fetch_fence     (),
      .wb_fc_line_valid   (),
      .wb_fc_line         (),
      .wb_fc_closed       (),
      .wb_regs_write_error(),
      .m_axi_model_awvalid(),
      .m_axi_model_awready(awready),
      .m_axi_model_awid   (),
      .m_axi_model_awaddr (),
      .m_axi_model_awlen  (),
      .m_axi_model_awsize (),
      .m_axi_model_awburst(),
      .m_axi_model_awlock (),
      .m_axi_model_awcache(),
      .m_axi_model_awprot (),
      .m_axi_model_awqos  (),
      .m_axi_model_wvalid (),
      .m_axi_model_wready (wready),
      .m_axi_model_wdata  (),
      .m_axi_model_wstrb  (),
      .m_axi_model_wlast  (),
      .m_axi_model_bvalid (bvalid),
      .m_axi_model_bready (),
      .m_axi_model_bid    ('0),
      .m_axi_model_bresp  (bresp)
  );

  assign beat_occupied = u_writeback.beat_valid_q || u_writeback.beat_end_only_q;

  // the burst queue takes pushes without back-pressure
  always_comb begin
    if (rst_n) begin
      no_overflow : assert (!u_writeback.awq_push || u_writeback.awq_push_ready);
`ifndef BOUNDED
      engine_credits : assert (32'(credits_q) + 32'(credit) == 32'(u_writeback.credits_out_q));
      entries_reserved : assert (32'(u_writeback.u_aw_queue.count_q) + 32'(beat_occupied) +
          32'(u_writeback.credits_out_q) <= AWQ_DEPTH);
`endif
    end
  end

endmodule

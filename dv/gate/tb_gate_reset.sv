module tb_gate_reset;
  import egb_pkg::*;

  localparam int unsigned RESET_CLOCKS = 16;
  localparam int unsigned RUN_CLOCKS = 256;

  logic clk;
  logic rst_n;
  int unsigned unknown_count;

  logic s_axis_video_tready;
  logic s_axis_short_tready;
  logic m_axis_video_tvalid;
  logic [AXIS_DATA_W-1:0] m_axis_video_tdata;
  logic m_axis_video_tuser;
  logic m_axis_video_tlast;
  logic m_axi_model_awvalid;
  logic [MODEL_ID_W-1:0] m_axi_model_awid;
  logic [MODEL_ADDR_W-1:0] m_axi_model_awaddr;
  logic [7:0] m_axi_model_awlen;
  logic [2:0] m_axi_model_awsize;
  logic [1:0] m_axi_model_awburst;
  logic m_axi_model_awlock;
  logic [3:0] m_axi_model_awcache;
  logic [2:0] m_axi_model_awprot;
  logic [3:0] m_axi_model_awqos;
  logic m_axi_model_wvalid;
  logic [MODEL_DATA_W-1:0] m_axi_model_wdata;
  logic [MODEL_DATA_W/8-1:0] m_axi_model_wstrb;
  logic m_axi_model_wlast;
  logic m_axi_model_bready;
  logic m_axi_model_arvalid;
  logic [MODEL_ID_W-1:0] m_axi_model_arid;
  logic [MODEL_ADDR_W-1:0] m_axi_model_araddr;
  logic [7:0] m_axi_model_arlen;
  logic [2:0] m_axi_model_arsize;
  logic [1:0] m_axi_model_arburst;
  logic m_axi_model_arlock;
  logic [3:0] m_axi_model_arcache;
  logic [2:0] m_axi_model_arprot;
  logic [3:0] m_axi_model_arqos;
  logic m_axi_model_rready;
  logic m_axi_mask_awvalid;
  logic [MASK_ID_W-1:0] m_axi_mask_awid;
  logic [MASK_ADDR_W-1:0] m_axi_mask_awaddr;
  logic [7:0] m_axi_mask_awlen;
  logic [2:0] m_axi_mask_awsize;
  logic [1:0] m_axi_mask_awburst;
  logic m_axi_mask_awlock;
  logic [3:0] m_axi_mask_awcache;
  logic [2:0] m_axi_mask_awprot;
  logic [3:0] m_axi_mask_awqos;
  logic m_axi_mask_wvalid;
  logic [MASK_DATA_W-1:0] m_axi_mask_wdata;
  logic [MASK_DATA_W/8-1:0] m_axi_mask_wstrb;
  logic m_axi_mask_wlast;
  logic m_axi_mask_bready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  // inputs idle and known, every state element of the netlist unknown
  egb_top u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_video_tvalid(1'b0),
      .s_axis_video_tready(s_axis_video_tready),
      .s_axis_video_tdata ('0),
      .s_axis_video_tuser (1'b0),
      .s_axis_video_tlast (1'b0),
      .s_axis_short_tvalid(1'b0),
      .s_axis_short_tready(s_axis_short_tready),
      .s_axis_short_tdata ('0),
      .s_axis_short_tuser (1'b0),
      .s_axis_short_tlast (1'b0),
      .m_axis_video_tvalid(m_axis_video_tvalid),
      .m_axis_video_tready(1'b1),
      .m_axis_video_tdata (m_axis_video_tdata),
      .m_axis_video_tuser (m_axis_video_tuser),
      .m_axis_video_tlast (m_axis_video_tlast),
      .m_axi_model_awvalid(m_axi_model_awvalid),
      .m_axi_model_awready(1'b1),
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
      .m_axi_model_wready (1'b1),
      .m_axi_model_wdata  (m_axi_model_wdata),
      .m_axi_model_wstrb  (m_axi_model_wstrb),
      .m_axi_model_wlast  (m_axi_model_wlast),
      .m_axi_model_bvalid (1'b0),
      .m_axi_model_bready (m_axi_model_bready),
      .m_axi_model_bid    ('0),
      .m_axi_model_bresp  ('0),
      .m_axi_model_arvalid(m_axi_model_arvalid),
      .m_axi_model_arready(1'b1),
      .m_axi_model_arid   (m_axi_model_arid),
      .m_axi_model_araddr (m_axi_model_araddr),
      .m_axi_model_arlen  (m_axi_model_arlen),
      .m_axi_model_arsize (m_axi_model_arsize),
      .m_axi_model_arburst(m_axi_model_arburst),
      .m_axi_model_arlock (m_axi_model_arlock),
      .m_axi_model_arcache(m_axi_model_arcache),
      .m_axi_model_arprot (m_axi_model_arprot),
      .m_axi_model_arqos  (m_axi_model_arqos),
      .m_axi_model_rvalid (1'b0),
      .m_axi_model_rready (m_axi_model_rready),
      .m_axi_model_rid    ('0),
      .m_axi_model_rdata  ('0),
      .m_axi_model_rresp  ('0),
      .m_axi_model_rlast  (1'b0),
      .m_axi_mask_awvalid (m_axi_mask_awvalid),
      .m_axi_mask_awready (1'b1),
      .m_axi_mask_awid    (m_axi_mask_awid),
      .m_axi_mask_awaddr  (m_axi_mask_awaddr),
      .m_axi_mask_awlen   (m_axi_mask_awlen),
      .m_axi_mask_awsize  (m_axi_mask_awsize),
      .m_axi_mask_awburst (m_axi_mask_awburst),
      .m_axi_mask_awlock  (m_axi_mask_awlock),
      .m_axi_mask_awcache (m_axi_mask_awcache),
      .m_axi_mask_awprot  (m_axi_mask_awprot),
      .m_axi_mask_awqos   (m_axi_mask_awqos),
      .m_axi_mask_wvalid  (m_axi_mask_wvalid),
      .m_axi_mask_wready  (1'b1),
      .m_axi_mask_wdata   (m_axi_mask_wdata),
      .m_axi_mask_wstrb   (m_axi_mask_wstrb),
      .m_axi_mask_wlast   (m_axi_mask_wlast),
      .m_axi_mask_bvalid  (1'b0),
      .m_axi_mask_bready  (m_axi_mask_bready),
      .m_axi_mask_bid     ('0),
      .m_axi_mask_bresp   ('0),
      .apb_psel           (1'b0),
      .apb_penable        (1'b0),
      .apb_pwrite         (1'b0),
      .apb_paddr          ('0),
      .apb_pwdata         ('0),
      .apb_pstrb          ('0),
      .apb_pprot          ('0),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .irq                (irq)
  );

  // handshakes, the interrupt and the APB response
  function automatic logic [13:0] control_outputs();
    return {
      s_axis_video_tready,
      s_axis_short_tready,
      m_axis_video_tvalid,
      m_axi_model_awvalid,
      m_axi_model_wvalid,
      m_axi_model_bready,
      m_axi_model_arvalid,
      m_axi_model_rready,
      m_axi_mask_awvalid,
      m_axi_mask_wvalid,
      m_axi_mask_bready,
      apb_pready,
      apb_pslverr,
      irq
    };
  endfunction

  always #1.389ns clk = (clk === 1'b0);

  task automatic check_outputs(input string phase, input int unsigned cycle);
    if ($isunknown(control_outputs())) begin
      unknown_count++;
      $error("%s clock %0d: control outputs %b", phase, cycle, control_outputs());
    end
  endtask

  initial begin
    unknown_count = 0;
    rst_n = 1'b0;

    // let the clock run twice, then check while the reset is held
    repeat (2) @(posedge clk);
    for (int unsigned cycle = 2; cycle < RESET_CLOCKS; cycle++) begin
      @(negedge clk);
      check_outputs("in reset", cycle);
    end

    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < RUN_CLOCKS; cycle++) begin
      @(negedge clk);
      check_outputs("after reset", cycle);
    end

    if (unknown_count == 0) begin
      $display("PASS every control output known in and after reset");
    end else begin
      $display("FAIL %0d clocks with an unknown control output", unknown_count);
    end
    $finish;
  end

endmodule

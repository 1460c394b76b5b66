module egb_mask_writer
  import egb_pkg::*;
  import egb_stats_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               stats_mw_valid,
    output logic                               mw_stats_ready,
    input  egb_mask_word_t                     stats_mw_word,
    output logic                               mw_stats_frame_done,
    output logic                               mw_stats_error,
    output logic                               m_axi_mask_awvalid,
    input  logic                               m_axi_mask_awready,
    output logic           [    MASK_ID_W-1:0] m_axi_mask_awid,
    output logic           [  MASK_ADDR_W-1:0] m_axi_mask_awaddr,
    output logic           [              7:0] m_axi_mask_awlen,
    output logic           [              2:0] m_axi_mask_awsize,
    output logic           [              1:0] m_axi_mask_awburst,
    output logic                               m_axi_mask_awlock,
    output logic           [              3:0] m_axi_mask_awcache,
    output logic           [              2:0] m_axi_mask_awprot,
    output logic           [              3:0] m_axi_mask_awqos,
    output logic                               m_axi_mask_wvalid,
    input  logic                               m_axi_mask_wready,
    output logic           [  MASK_DATA_W-1:0] m_axi_mask_wdata,
    output logic           [MASK_DATA_W/8-1:0] m_axi_mask_wstrb,
    output logic                               m_axi_mask_wlast,
    input  logic                               m_axi_mask_bvalid,
    output logic                               m_axi_mask_bready,
    // one ID is used, so the response ID is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic           [    MASK_ID_W-1:0] m_axi_mask_bid,
    input  logic           [              1:0] m_axi_mask_bresp
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned OUTSTANDING_W = $clog2(MASK_OUTSTANDING + 1);
  localparam int unsigned BURST_COUNT_W = 8;
  localparam int unsigned MARKERS = 4;
  localparam int unsigned PAGE_W = $clog2(MASK_PAGE_WORDS);

  if (MASK_OUTSTANDING >= 2 ** (BURST_COUNT_W - 1)) begin : g_count_bad
    $error("BURST_COUNT_W is too narrow for MASK_OUTSTANDING");
  end

  typedef struct packed {
    logic                        marker;
    logic [MASK_WORD_ADDR_W-1:0] addr;
    logic [MASK_LEN_W-1:0]       len;
  } burst_t;

  // burst former
  logic word_fire;
  logic flush_fire;
  logic marker_fire;
  logic burst_open_q;
  logic [MASK_WORD_ADDR_W-1:0] burst_addr_q;
  logic [MASK_LEN_W-1:0] burst_len_q;
  logic [MASK_WORD_ADDR_W-1:0] burst_start;
  logic [MASK_LEN_W-1:0] burst_len;
  logic burst_close;

  // buffers
  logic data_push_ready;
  logic data_head_valid;
  logic [MASK_DATA_W-1:0] data_head;
  logic data_pop;
  burst_t burst_push;
  logic burst_push_valid;
  logic burst_push_ready;
  logic burst_head_valid;
  burst_t burst_head;
  logic burst_pop;

  // address channel
  logic aw_valid_q;
  logic [MASK_WORD_ADDR_W-1:0] aw_addr_q;
  logic [MASK_LEN_W-1:0] aw_len_q;
  logic aw_load;
  logic aw_fire;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic [BURST_COUNT_W-1:0] issued_q;

  // data channel
  // only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic open_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic open_head_valid;
  logic [MASK_LEN_W-1:0] open_head_len;
  logic [MASK_LEN_W-1:0] beat_q;
  logic w_valid_q;
  logic [MASK_DATA_W-1:0] w_data_q;
  logic w_last_q;
  logic w_load;
  logic w_load_last;

  // responses and frame completion
  logic bready_q;
  logic b_fire;
  logic [BURST_COUNT_W-1:0] acked_q;
  logic marker_push_ready;
  logic marker_head_valid;
  logic [BURST_COUNT_W-1:0] marker_head;
  logic [BURST_COUNT_W-1:0] marker_distance;
  logic frame_done;

  // word intake
  assign mw_stats_ready = data_push_ready && burst_push_ready;
  assign word_fire = stats_mw_valid && mw_stats_ready && !stats_mw_word.marker &&
      !stats_mw_word.flush;
  assign flush_fire = stats_mw_valid && mw_stats_ready && stats_mw_word.flush;
  assign marker_fire = stats_mw_valid && mw_stats_ready && stats_mw_word.marker;

  // burst cut: 16 beats, a 4 KB page end, or the end of a line or tile row
  assign burst_start = burst_open_q ? burst_addr_q : stats_mw_word.addr;
  assign burst_len = burst_open_q ? burst_len_q + 1'b1 : '0;
  assign burst_close = stats_mw_word.last || (burst_len == MASK_LEN_W'(MASK_BURST_BEATS - 1)) ||
      (stats_mw_word.addr[PAGE_W-1:0] == PAGE_W'(MASK_PAGE_WORDS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open_q <= 1'b0;
      burst_addr_q <= '0;
      burst_len_q  <= '0;
    end else begin
      if (word_fire || flush_fire) begin
        burst_open_q <= word_fire && !burst_close;
      end
      if (word_fire) begin
        burst_addr_q <= burst_start;
        burst_len_q  <= burst_len;
      end
    end
  end

  always_comb begin
    burst_push = '0;
    burst_push_valid = 1'b0;
    if (marker_fire) begin
      burst_push_valid  = 1'b1;
      burst_push.marker = 1'b1;
    end else if (flush_fire) begin
      burst_push_valid = burst_open_q;
      burst_push.addr  = burst_addr_q;
      burst_push.len   = burst_len_q;
    end else if (word_fire && burst_close) begin
      burst_push_valid = 1'b1;
      burst_push.addr  = burst_start;
      burst_push.len   = burst_len;
    end
  end

  egb_fifo #(
      .WIDTH(MASK_DATA_W),
      .DEPTH(MASK_BUFFER_WORDS)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(word_fire),
      .push_ready(data_push_ready),
      .push_data (stats_mw_word.data),
      .pop_valid (data_head_valid),
      .pop_ready (data_pop),
      .pop_data  (data_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  egb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MASK_BUFFER_WORDS)
  ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_push_valid),
      .push_ready(burst_push_ready),
      .push_data (burst_push),
      .pop_valid (burst_head_valid),
      .pop_ready (burst_pop),
      .pop_data  (burst_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // address channel
  // A marker leaves the queue once every burst ahead of it has been issued, and
  // records how many bursts must be acknowledged before its frame is done.
  assign aw_fire = aw_valid_q && m_axi_mask_awready;
  assign aw_load = burst_head_valid && !burst_head.marker && (!aw_valid_q || m_axi_mask_awready) &&
      (outstanding_q != OUTSTANDING_W'(MASK_OUTSTANDING));
  assign burst_pop = aw_load || (burst_head_valid && burst_head.marker && marker_push_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= burst_head.addr;
      aw_len_q   <= burst_head.len;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      issued_q <= '0;
    end else begin
      if (aw_load != b_fire) begin
        outstanding_q <= aw_load ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
      if (aw_load) begin
        issued_q <= issued_q + 1'b1;
      end
    end
  end

  assign m_axi_mask_awvalid = aw_valid_q;
  assign m_axi_mask_awid = '0;
  assign m_axi_mask_awaddr = {aw_addr_q, {(MASK_ADDR_W - MASK_WORD_ADDR_W) {1'b0}}};
  assign m_axi_mask_awlen = 8'(aw_len_q);
  assign m_axi_mask_awsize = MASK_AWSIZE;
  assign m_axi_mask_awburst = AXI_BURST_INCR;
  assign m_axi_mask_awlock = 1'b0;
  assign m_axi_mask_awcache = MASK_AWCACHE;
  assign m_axi_mask_awprot = '0;
  assign m_axi_mask_awqos = '0;

  // data channel, beats only of bursts whose address was accepted
  egb_fifo #(
      .WIDTH(MASK_LEN_W),
      .DEPTH(MASK_OUTSTANDING)
  ) u_open (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_fire),
      .push_ready(open_push_ready),
      .push_data (aw_len_q),
      .pop_valid (open_head_valid),
      .pop_ready (w_load_last),
      .pop_data  (open_head_len),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_load = open_head_valid && data_head_valid && (!w_valid_q || m_axi_mask_wready);
  assign w_load_last = w_load && (beat_q == open_head_len);
  assign data_pop = w_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
    end else if (w_load) begin
      beat_q <= w_load_last ? '0 : beat_q + 1'b1;
      w_valid_q <= 1'b1;
      w_last_q <= w_load_last;
    end else if (m_axi_mask_wready) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      w_data_q <= data_head;
    end
  end

  assign m_axi_mask_wvalid = w_valid_q;
  assign m_axi_mask_wdata  = w_data_q;
  assign m_axi_mask_wstrb  = '1;
  assign m_axi_mask_wlast  = w_last_q;

  // responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_mask_bready = bready_q;
  assign b_fire = m_axi_mask_bvalid && bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_q <= '0;
      mw_stats_error <= 1'b0;
    end else begin
      if (b_fire) begin
        acked_q <= acked_q + 1'b1;
      end
      mw_stats_error <= b_fire && m_axi_mask_bresp[1];
    end
  end

  // frame completion
  egb_fifo #(
      .WIDTH(BURST_COUNT_W),
      .DEPTH(MARKERS)
  ) u_markers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_pop && !aw_load),
      .push_ready(marker_push_ready),
      .push_data (issued_q),
      .pop_valid (marker_head_valid),
      .pop_ready (frame_done),
      .pop_data  (marker_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the counts wrap, and at most MASK_OUTSTANDING bursts separate them, which the
  // sign bit of the difference covers
  assign marker_distance = acked_q - marker_head;
  assign frame_done = marker_head_valid && !marker_distance[BURST_COUNT_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mw_stats_frame_done <= 1'b0;
    end else begin
      mw_stats_frame_done <= frame_done;
    end
  end

endmodule

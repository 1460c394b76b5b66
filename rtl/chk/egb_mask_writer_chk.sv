// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_mask_writer_chk
  import egb_pkg::*;
  import egb_stats_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               stats_mw_valid,
    input logic                               mw_stats_ready,
    input egb_mask_word_t                     stats_mw_word,
    input logic                               burst_open_q,
    input logic                               open_push_ready,
    input logic                               m_axi_mask_awvalid,
    input logic                               m_axi_mask_awready,
    input logic           [    MASK_ID_W-1:0] m_axi_mask_awid,
    input logic           [  MASK_ADDR_W-1:0] m_axi_mask_awaddr,
    input logic           [              7:0] m_axi_mask_awlen,
    input logic           [              2:0] m_axi_mask_awsize,
    input logic           [              1:0] m_axi_mask_awburst,
    input logic           [              3:0] m_axi_mask_awcache,
    input logic                               m_axi_mask_wvalid,
    input logic                               m_axi_mask_wready,
    input logic           [  MASK_DATA_W-1:0] m_axi_mask_wdata,
    input logic           [MASK_DATA_W/8-1:0] m_axi_mask_wstrb,
    input logic                               m_axi_mask_wlast,
    input logic                               m_axi_mask_bvalid,
    input logic                               m_axi_mask_bready
);

  // twice the limit, so that a design past the limit meets its own assertion
  // rather than a wrapped length queue
  localparam int unsigned QUEUE = 2 * MASK_OUTSTANDING;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  int outstanding_q;
  logic [7:0] len_q[QUEUE];
  logic [QUEUE_W-1:0] len_head_q;
  int len_count_q;
  int beat_q;

  assign aw_fire = m_axi_mask_awvalid && m_axi_mask_awready;
  assign w_fire  = m_axi_mask_wvalid && m_axi_mask_wready;
  assign b_fire  = m_axi_mask_bvalid && m_axi_mask_bready;

  // reset
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      !m_axi_mask_awvalid && !m_axi_mask_wvalid && !m_axi_mask_bready)
  else $error("mask port active in reset");

  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  logic [MASK_ADDR_W-1:0] m_axi_mask_awaddr_prev_q;
  logic [7:0] m_axi_mask_awlen_prev_q;
  logic [MASK_DATA_W-1:0] m_axi_mask_wdata_prev_q;
  logic m_axi_mask_wlast_prev_q;
  logic [MASK_DATA_W/8-1:0] m_axi_mask_wstrb_prev_q;

  always_ff @(posedge clk) begin
    m_axi_mask_awaddr_prev_q <= m_axi_mask_awaddr;
    m_axi_mask_awlen_prev_q  <= m_axi_mask_awlen;
    m_axi_mask_wdata_prev_q  <= m_axi_mask_wdata;
    m_axi_mask_wlast_prev_q  <= m_axi_mask_wlast;
    m_axi_mask_wstrb_prev_q  <= m_axi_mask_wstrb;
  end

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_mask_awvalid && !m_axi_mask_awready |=> m_axi_mask_awvalid &&
      (m_axi_mask_awaddr == m_axi_mask_awaddr_prev_q) && (m_axi_mask_awlen == m_axi_mask_awlen_prev_q))
  else $error("AW dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_mask_wvalid && !m_axi_mask_wready |=> m_axi_mask_wvalid &&
      (m_axi_mask_wdata == m_axi_mask_wdata_prev_q) && (m_axi_mask_wlast == m_axi_mask_wlast_prev_q) && (m_axi_mask_wstrb == m_axi_mask_wstrb_prev_q))
  else $error("W dropped or changed before it was taken");

  // burst shape
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_mask_awvalid |-> m_axi_mask_awid == '0 && m_axi_mask_awsize == MASK_AWSIZE &&
      m_axi_mask_awburst == AXI_BURST_INCR && m_axi_mask_awcache == MASK_AWCACHE &&
      m_axi_mask_awaddr[3:0] == '0 && m_axi_mask_awlen < 8'(MASK_BURST_BEATS))
  else $error("AW attributes");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_mask_awvalid |-> 9'(m_axi_mask_awaddr[11:4]) + 9'(m_axi_mask_awlen) < 9'(MASK_PAGE_WORDS))
  else $error("burst crosses a 4 KB boundary");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_mask_wvalid |-> m_axi_mask_wstrb == '1)
  else $error("partial strobe");

  // burst lengths against wlast, W only behind its AW
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      len_head_q <= '0;
      len_count_q <= 0;
      beat_q <= 0;
      outstanding_q <= 0;
    end else begin
      if (aw_fire) begin
        len_q[len_head_q+QUEUE_W'(len_count_q)] <= m_axi_mask_awlen;
      end
      if (w_fire) begin
        beat_q <= m_axi_mask_wlast ? 0 : beat_q + 1;
        if (m_axi_mask_wlast) begin
          len_head_q <= len_head_q + 1'b1;
        end
      end
      len_count_q   <= len_count_q + int'(aw_fire) - int'(w_fire && m_axi_mask_wlast);
      outstanding_q <= outstanding_q + int'(aw_fire) - int'(b_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> len_count_q > 0)
  else $error("W beat before its AW");

  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && len_count_q > 0 |-> m_axi_mask_wlast == (beat_q == int'(len_q[len_head_q])))
  else $error("wlast does not match awlen");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= int'(MASK_OUTSTANDING))
  else $error("too many writes outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding_q > 0)
  else $error("write response with no write outstanding");

  // intake
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_mw_valid && stats_mw_word.marker |-> !burst_open_q)
  else $error("frame marker inside an open burst");

  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> open_push_ready)
  else $error("burst length queue overflow");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{mw_stats_ready, stats_mw_word.addr, stats_mw_word.data,
      stats_mw_word.last, stats_mw_word.flush};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_mask_writer egb_mask_writer_chk u_mask_writer_chk (.*);

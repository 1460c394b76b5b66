// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_fetch_chk
  import egb_pkg::*;
#(
    parameter int unsigned FETCH_OUTSTANDING = 8,
    parameter int unsigned BUF_WORDS = 1024,
    parameter int unsigned USED_W = 11,
    parameter int unsigned OUT_W = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              fc_fetch_start,
    input logic                              eng_fetch_cut,
    input logic                              start_held_q,
    input logic                              start_take,
    input logic                              start_follows,
    input logic           [MODEL_ADDR_W-1:0] start_base_q,
    input logic           [      PAIR_W-1:0] start_pairs_q,
    input logic                              prev_valid_q,
    input logic           [ FRAME_SEQ_W-1:0] prev_seq_q,
    input logic                              wait_closed_q,
    input logic                              fence_seen_q,
    input egb_fence_t                        wb_fetch_fence,
    input logic                              ar_fire,
    input logic                              ar_single_q,
    input logic                              r_fire,
    input logic                              r_dropping,
    input logic           [      USED_W-1:0] reserved_q,
    input logic           [      USED_W-1:0] used_q,
    input logic           [       OUT_W-1:0] outstanding,
    input logic                              fetch_eng_valid,
    input logic                              fetch_eng_ready,
    input egb_fetch_rec_t                    fetch_eng_rec,
    input logic                              m_axi_model_arvalid,
    input logic                              m_axi_model_arready,
    input logic           [MODEL_ADDR_W-1:0] m_axi_model_araddr,
    input logic           [             7:0] m_axi_model_arlen,
    input logic                              m_axi_model_rvalid
);

  logic [MODEL_ADDR_W-1:0] frame_base_q;
  logic [      PAIR_W-1:0] frame_pairs_q;
  logic [MODEL_ADDR_W-1:0] next_addr_q;
  logic                    next_valid_q;
  logic [            31:0] burst_first;
  logic [            31:0] burst_recs;
  logic [            31:0] burst_last_line;
  logic [ FRAME_SEQ_W-1:0] fence_ahead;
  logic                    fence_allows;

  // frame position seen on AR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (start_take) begin
      next_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_take) begin
      frame_base_q  <= start_base_q;
      frame_pairs_q <= start_pairs_q;
      next_addr_q   <= start_base_q;
    end else if (ar_fire) begin
      next_addr_q <= m_axi_model_araddr + MODEL_ADDR_W'({m_axi_model_arlen + 8'd1, 6'd0});
    end
  end

  // independent fence check, simulation only
  assign burst_first = 32'((m_axi_model_araddr - frame_base_q) >> 5);
  assign burst_recs = 32'((int'(m_axi_model_arlen) + 1) * 2) - 32'(ar_single_q);
  assign burst_last_line = (burst_first + burst_recs - 1) / 32'(frame_pairs_q);
  assign fence_ahead = wb_fetch_fence.seq - prev_seq_q;
  assign fence_allows = !prev_valid_q || (fence_seen_q && (
      ((fence_ahead != '0) && (fence_ahead < 8'd128)) ||
      ((fence_ahead == '0) && wb_fetch_fence.closed) ||
      ((fence_ahead == '0) && !wait_closed_q &&
       (32'(wb_fetch_fence.lines_done) > burst_last_line))));

  // address channel rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid && !m_axi_model_arready |=> m_axi_model_arvalid &&
      $stable(
      m_axi_model_araddr
  ) && $stable(
      m_axi_model_arlen
  ))
  else $error("AR changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_arvalid |-> (m_axi_model_arlen < 8'(BURST_MAX_BEATS)) &&
      (m_axi_model_araddr[5:0] == 6'd0) &&
      ((13'(m_axi_model_araddr[11:0]) + 13'((int'(m_axi_model_arlen) + 1) * MODEL_BEAT_BYTES)) <= 13'(BOUNDARY_BYTES)))
  else $error("read burst too long, misaligned or crossing 4 KB");

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> next_valid_q && (m_axi_model_araddr == next_addr_q))
  else $error("read burst out of address order");

  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> fence_allows)
  else $error("read burst overtook the fence");

  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUT_W'(FETCH_OUTSTANDING))
  else $error("too many read bursts outstanding");

  // read data and buffer
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_rvalid |-> outstanding != '0)
  else $error("R beat with no read outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) r_fire && !r_dropping |-> reserved_q != '0)
  else $error("R beat without reserved space");

  assert property (@(posedge clk) disable iff (!rst_n) used_q <= USED_W'(BUF_WORDS))
  else $error("fetch buffer overfilled");

  // starts and delivery
  assert property (@(posedge clk) disable iff (!rst_n) fc_fetch_start |-> !start_held_q)
  else $error("second start while one is held");

  // a frame after a bypass run reads unfenced, so every earlier write must have landed
  assert property (@(posedge clk) disable iff (!rst_n)
      start_take && !start_follows |-> wb_fetch_fence.closed && (outstanding == '0))
  else $error("frame after a bypass run started with writes or reads outstanding");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_eng_valid && !fetch_eng_ready && !eng_fetch_cut |=>
      fetch_eng_valid && $stable(
      fetch_eng_rec
  ))
  else $error("record changed before it was taken");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = wb_fetch_fence.open;

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_fetch egb_fetch_chk #(
    .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
    .BUF_WORDS(BUF_WORDS),
    .USED_W(USED_W),
    .OUT_W(OUT_W)
) u_fetch_chk (.*);

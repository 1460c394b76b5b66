// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_writeback_chk
  import egb_pkg::*;
#(
    parameter int unsigned WB_CREDITS = 124,
    parameter int unsigned BUF_WORDS  = 64,
    parameter int unsigned WRITES_MAX = 16,
    parameter int unsigned WRITES_W   = 5
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  eng_wb_valid,
    input logic                                  wb_eng_credit,
    input logic                                  awq_push,
    input logic                                  awq_push_ready,
    input logic                                  aw_fire,
    input logic                                  aw_tag,
    input logic           [                 6:0] words_q,
    input logic           [        WRITES_W-1:0] writes_q,
    input logic                                  m_axi_model_awvalid,
    input logic                                  m_axi_model_awready,
    input logic           [    MODEL_ADDR_W-1:0] m_axi_model_awaddr,
    input logic           [                 7:0] m_axi_model_awlen,
    input logic                                  m_axi_model_wvalid,
    input logic                                  m_axi_model_wready,
    input logic           [    MODEL_DATA_W-1:0] m_axi_model_wdata,
    input logic           [MODEL_BEAT_BYTES-1:0] m_axi_model_wstrb,
    input logic                                  m_axi_model_wlast,
    input logic                                  m_axi_model_bvalid,
    input egb_fence_t                            wb_fetch_fence,
    input logic                                  wb_fc_line_valid,
    input egb_line_done_t                        wb_fc_line
);

  localparam int unsigned HALF_BYTES = MODEL_BEAT_BYTES / 2;

  int held_q;
  int aw_bursts_q;
  int w_bursts_q;
  logic [MODEL_ADDR_W-1:0] last_end_q;
  logic last_valid_q;
  logic last_tag_q;

  // records and markers held against the engine's credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 0;
      aw_bursts_q  <= 0;
      w_bursts_q   <= 0;
      last_valid_q <= 1'b0;
    end else begin
      held_q <= held_q + int'(eng_wb_valid) - int'(wb_eng_credit);
      aw_bursts_q <= aw_bursts_q + int'(aw_fire);
      w_bursts_q <= w_bursts_q + int'(m_axi_model_wvalid && m_axi_model_wready && m_axi_model_wlast);
      if (aw_fire) begin
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      last_tag_q <= aw_tag;
      last_end_q <= m_axi_model_awaddr + MODEL_ADDR_W'({m_axi_model_awlen + 8'd1, 6'd0});
    end
  end

  // credits and buffer
  assert property (@(posedge clk) disable iff (!rst_n) held_q >= 0 && held_q <= int'(WB_CREDITS))
  else $error("writeback credits out of range");

  assert property (@(posedge clk) disable iff (!rst_n) words_q <= 7'(BUF_WORDS))
  else $error("writeback buffer overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) awq_push |-> awq_push_ready)
  else $error("burst queue overflow");

  // address channel rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid && !m_axi_model_awready |=> m_axi_model_awvalid &&
      $stable(
      m_axi_model_awaddr
  ) && $stable(
      m_axi_model_awlen
  ))
  else $error("AW changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_awvalid |-> (m_axi_model_awlen < 8'(BURST_MAX_BEATS)) &&
      (m_axi_model_awaddr[5:0] == 6'd0) &&
      ((13'(m_axi_model_awaddr[11:0]) + 13'((int'(m_axi_model_awlen) + 1) * MODEL_BEAT_BYTES)) <= 13'(BOUNDARY_BYTES)))
  else $error("write burst too long, misaligned or crossing 4 KB");

  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && last_valid_q && (aw_tag == last_tag_q) |-> m_axi_model_awaddr == last_end_q)
  else $error("write burst out of address order");

  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= WRITES_W'(WRITES_MAX))
  else $error("too many write bursts outstanding");

  // data channel rules
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid && !m_axi_model_wready |=> m_axi_model_wvalid &&
      $stable(
      m_axi_model_wdata
  ) && $stable(
      m_axi_model_wstrb
  ) && $stable(
      m_axi_model_wlast
  ))
  else $error("W changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid |-> (m_axi_model_wstrb == '1) ||
      (m_axi_model_wlast && (m_axi_model_wstrb == {{HALF_BYTES{1'b0}}, {HALF_BYTES{1'b1}}})))
  else $error("partial strobe other than the low half of a last beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_model_wvalid |-> w_bursts_q < aw_bursts_q)
  else $error("W beat ahead of its AW");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_model_bvalid |-> writes_q != '0)
  else $error("B response with no write outstanding");

  // fence
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fetch_fence.closed |-> !wb_fetch_fence.open)
  else $error("fence frame both open and closed");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_fc_line_valid |=> wb_fetch_fence.lines_done == $past(
      wb_fc_line.line
  ) + 1'b1)
  else $error("line report out of step with the fence");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{wb_fetch_fence.seq, wb_fc_line.seq, wb_fc_line.error};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_writeback egb_writeback_chk #(
    .WB_CREDITS(WB_CREDITS),
    .BUF_WORDS (BUF_WORDS),
    .WRITES_MAX(WRITES_MAX),
    .WRITES_W  (WRITES_W)
) u_writeback_chk (.*);

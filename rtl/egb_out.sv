module egb_out
  import egb_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fc_out_valid,
    output logic                       fc_out_ready,
    // a bypass beat needs no zone or model flags
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_pix_t                   fc_out_pix,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       m_axis_video_tvalid,
    input  logic                       m_axis_video_tready,
    output logic     [AXIS_DATA_W-1:0] m_axis_video_tdata,
    output logic                       m_axis_video_tuser,
    output logic                       m_axis_video_tlast,
    output logic                       out_fc_idle,
    output logic                       out_fc_eof
);

  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // the fields of a bypass beat that the output needs
  typedef struct packed {
    logic               cut;
    logic               sof;
    logic               eol;
    logic               eof;
    logic               pad;
    logic [COORD_W-1:0] x;
    logic [PIX_W-1:0]   luma;
    logic [PIX_W-1:0]   chroma;
  } pixel_t;

  typedef struct packed {
    logic                   eof;
    logic                   tuser;
    logic                   tlast;
    logic [AXIS_DATA_W-1:0] tdata;
  } beat_t;

  pixel_t in_pix;
  pixel_t head;
  logic head_valid;
  logic head_take;
  // only the bound checker reads it
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SKID_COUNT_W-1:0] in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic fill_q;
  logic [COORD_W-1:0] fill_x_q;
  logic [COORD_W-1:0] fill_last_q;
  logic [COORD_W-1:0] line_x_q;
  logic cut_eof;

  beat_t skid_push;
  beat_t skid_head;
  logic skid_push_valid;
  logic skid_push_ready;
  logic skid_head_valid;
  logic [SKID_COUNT_W-1:0] skid_count;
  logic skid_pop;

  assign in_pix = '{
          cut: fc_out_pix.cut,
          sof: fc_out_pix.sof,
          eol: fc_out_pix.eol,
          eof: fc_out_pix.eof,
          pad: fc_out_pix.pad,
          x: fc_out_pix.x,
          luma: fc_out_pix.luma,
          chroma: fc_out_pix.chroma
      };

  // input skid, so the ready toward the frame controller leaves the count flops
  egb_fifo #(
      .WIDTH($bits(pixel_t)),
      .DEPTH(SKID_DEPTH)
  ) u_in_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fc_out_valid),
      .push_ready(fc_out_ready),
      .push_data (in_pix),
      .pop_valid (head_valid),
      .pop_ready (head_take),
      .pop_data  (head),
      .count     (in_count)
  );

  // beat formatting and cut-line completion
  // A cut at a line boundary sends nothing, so its end of frame is reported
  // once every earlier beat has left the port.
  always_comb begin
    head_take = 1'b0;
    skid_push_valid = 1'b0;
    skid_push = '0;
    cut_eof = 1'b0;

    if (fill_q) begin
      skid_push_valid = 1'b1;
      skid_push.tdata = {{(AXIS_DATA_W - 2 * PIX_W) {1'b0}}, VOID_CHROMA, VOID_LUMA};
      skid_push.tlast = (fill_x_q == fill_last_q);
      skid_push.eof   = (fill_x_q == fill_last_q);
    end else if (head_valid) begin
      if (head.cut) begin
        if (line_x_q != '0) begin
          head_take = 1'b1;
        end else if (skid_count == '0) begin
          head_take = 1'b1;
          cut_eof   = 1'b1;
        end
      end else begin
        skid_push_valid = 1'b1;
        head_take = skid_push_ready;
        skid_push.tuser = head.sof;
        skid_push.tlast = head.eol;
        skid_push.eof = head.eof;
        if (head.pad) begin
          skid_push.tdata = {{(AXIS_DATA_W - 2 * PIX_W) {1'b0}}, VOID_CHROMA, VOID_LUMA};
        end else begin
          skid_push.tdata = {{(AXIS_DATA_W - 2 * PIX_W) {1'b0}}, head.chroma, head.luma};
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      fill_x_q <= '0;
      fill_last_q <= '0;
      line_x_q <= '0;
    end else if (fill_q) begin
      if (skid_push_ready) begin
        fill_x_q <= fill_x_q + 1'b1;
        if (fill_x_q == fill_last_q) begin
          fill_q   <= 1'b0;
          line_x_q <= '0;
        end
      end
    end else if (head_take) begin
      if (head.cut) begin
        if (line_x_q != '0) begin
          fill_q <= 1'b1;
          fill_x_q <= line_x_q;
          fill_last_q <= head.x - 1'b1;
        end
      end else begin
        line_x_q <= head.eol ? '0 : line_x_q + 1'b1;
      end
    end
  end

  // skid buffer
  egb_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(skid_push_valid),
      .push_ready(skid_push_ready),
      .push_data (skid_push),
      .pop_valid (skid_head_valid),
      .pop_ready (m_axis_video_tready),
      .pop_data  (skid_head),
      .count     (skid_count)
  );

  assign skid_pop = skid_head_valid && m_axis_video_tready;
  assign m_axis_video_tvalid = skid_head_valid;
  assign m_axis_video_tdata = skid_head.tdata;
  assign m_axis_video_tuser = skid_head.tuser;
  assign m_axis_video_tlast = skid_head.tlast;

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_fc_eof <= 1'b0;
    end else begin
      out_fc_eof <= (skid_pop && skid_head.eof) || cut_eof;
    end
  end

  assign out_fc_idle = !head_valid && !fill_q && (skid_count == '0);

endmodule

module egb_stats_zone
  import egb_pkg::*;
  import egb_stats_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       pix_valid,
    input  logic                                       pix_sof,
    input  logic                                       pix_eof,
    input  logic                                       pix_fg,
    input  logic      [   COORD_W-1:0]                 pix_x,
    input  logic      [   COORD_W-1:0]                 pix_line,
    // freeze belongs to the engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  egb_zone_t [     ZONES-1:0]                 zone,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                       stats_regs_zone_valid,
    output logic      [     ZONES-1:0][ZONE_REG_W-1:0] stats_regs_zone_count,
    output logic      [ZONE_REG_W-1:0]                 stats_regs_zone_frame
);

  logic pix_valid_q;
  logic pix_sof_q;
  logic pix_eof_q;
  logic pix_fg_q;
  logic [COORD_W-1:0] pix_x_q;
  logic [COORD_W-1:0] pix_line_q;
  logic [ZONES-1:0] hit;
  logic [ZONES-1:0][ZONE_COUNT_W-1:0] count_q;
  logic [ZONE_REG_W-1:0] frame_q;

  // pixel stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pix_valid_q <= 1'b0;
      pix_sof_q <= 1'b0;
      pix_eof_q <= 1'b0;
      pix_fg_q <= 1'b0;
      pix_x_q <= '0;
      pix_line_q <= '0;
    end else begin
      pix_valid_q <= pix_valid;
      if (pix_valid) begin
        pix_sof_q  <= pix_sof;
        pix_eof_q  <= pix_eof;
        pix_fg_q   <= pix_fg;
        pix_x_q    <= pix_x;
        pix_line_q <= pix_line;
      end
    end
  end

  // membership
  always_comb begin
    for (int n = 0; n < ZONES; n++) begin
      hit[n] = zone[n].enable && (pix_x_q >= zone[n].x0) && (pix_x_q <= zone[n].x1) &&
          (pix_line_q >= zone[n].y0) && (pix_line_q <= zone[n].y1);
    end
  end

  // counting bank, restarted by every start of frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (pix_valid_q) begin
      for (int n = 0; n < ZONES; n++) begin
        count_q[n] <= (pix_sof_q ? '0 : count_q[n]) + ZONE_COUNT_W'(hit[n] && pix_fg_q);
      end
    end
  end

  // hand-over of a complete frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_regs_zone_valid <= 1'b0;
      frame_q <= '0;
    end else begin
      stats_regs_zone_valid <= pix_valid_q && pix_eof_q;
      if (pix_valid_q && pix_eof_q) begin
        frame_q <= frame_q + 1'b1;
      end
    end
  end

  always_comb begin
    for (int n = 0; n < ZONES; n++) begin
      stats_regs_zone_count[n] = ZONE_REG_W'(count_q[n]);
    end
  end

  assign stats_regs_zone_frame = frame_q;

endmodule

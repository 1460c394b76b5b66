// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_stats_chk
  import egb_pkg::*;
  import egb_stats_pkg::*;
#(
    parameter int unsigned SKID_DEPTH   = 2,
    parameter int unsigned SKID_COUNT_W = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             morph_stats_valid,
    input logic                             stats_morph_ready,
    input egb_mask_pix_t                    morph_stats_pix,
    input egb_snap_t     [             1:0] eng_snap,
    input logic                             stats_regs_zone_valid,
    input logic          [  ZONE_REG_W-1:0] stats_regs_zone_frame,
    input logic                             wb_stats_closed,
    input logic                             mw_stats_frame_done,
    input logic          [             2:0] wb_pending_q,
    input logic          [             2:0] mw_pending_q,
    input logic                             tile_rows_q,
    input logic                             pix_move,
    input logic          [             5:0] tile_col,
    input logic          [             2:0] tile_word_q,
    input logic                             fg,
    input logic                             in_valid,
    input logic                             move,
    input egb_mask_pix_t                    in_pix,
    input logic          [SKID_COUNT_W-1:0] in_count
);

  logic in_fire;
  logic [SKID_COUNT_W-1:0] in_count_model_q;
  logic frame_open_q;
  logic [COORD_W-1:0] next_x_q;
  logic [COORD_W-1:0] next_line_q;
  logic [COORD_W-1:0] width_q;
  logic [COORD_W-1:0] height_q;
  logic [ZONE_REG_W-1:0] complete_q;

  assign in_fire = morph_stats_valid && stats_morph_ready;

  // input beats in raster order, frame by frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      next_x_q <= '0;
      next_line_q <= '0;
      width_q <= '0;
      height_q <= '0;
      complete_q <= '0;
    end else if (in_fire) begin
      if (morph_stats_pix.cut || morph_stats_pix.eof) begin
        frame_open_q <= 1'b0;
        complete_q   <= complete_q + ZONE_REG_W'(!morph_stats_pix.cut);
      end else begin
        frame_open_q <= 1'b1;
      end
      if (!morph_stats_pix.cut) begin
        next_x_q <= morph_stats_pix.eol ? '0 : morph_stats_pix.x + 1'b1;
        next_line_q <= morph_stats_pix.line + COORD_W'(morph_stats_pix.eol);
      end
      if (morph_stats_pix.sof) begin
        width_q  <= eng_snap[morph_stats_pix.parity].cfg.width;
        height_q <= eng_snap[morph_stats_pix.parity].cfg.height;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      morph_stats_valid && !stats_morph_ready |=> morph_stats_valid && $stable(
      morph_stats_pix
  ))
  else $error("mask beat dropped or changed before it was taken");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> (in_count == '0))
  else $error("input beat held in reset");

  // input skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_model_q <= '0;
    end else begin
      in_count_model_q <= in_count_model_q + SKID_COUNT_W'(morph_stats_valid && stats_morph_ready)
          - SKID_COUNT_W'(in_valid && move);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (in_count <= SKID_COUNT_W'(SKID_DEPTH)) && (in_count == in_count_model_q))
  else $error("input skid buffer overflow or count differs from beats in and out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (stats_morph_ready == (in_count != SKID_COUNT_W'(SKID_DEPTH))) && (in_valid == (in_count != '0)))
  else $error("input ready or valid not formed from the skid buffer count");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !move |=> in_valid && $stable(
      in_pix
  ))
  else $error("input skid buffer head changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && morph_stats_pix.sof |-> !frame_open_q && !morph_stats_pix.cut &&
      morph_stats_pix.x == '0 && morph_stats_pix.line == '0)
  else $error("start of frame inside a frame or away from the origin");

  // a frame of which no pixel came out of the morphology is a lone cut beat
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && !morph_stats_pix.sof && !morph_stats_pix.cut |-> frame_open_q)
  else $error("pixel outside a frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && !morph_stats_pix.sof && !morph_stats_pix.cut |->
      morph_stats_pix.x == next_x_q && morph_stats_pix.line == next_line_q)
  else $error("pixel out of raster order");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire && !morph_stats_pix.sof && !morph_stats_pix.cut |->
      morph_stats_pix.eol == (morph_stats_pix.x == width_q - 1'b1) &&
      morph_stats_pix.eof == (morph_stats_pix.eol && morph_stats_pix.line == height_q - 1'b1))
  else $error("line or frame end away from the snapshot's size");

  // zone bank hand-over, once per complete frame and numbered in order
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      stats_regs_zone_frame
  ) |-> stats_regs_zone_valid)
  else $error("zone frame number changed without a hand-over");

  assert property (@(posedge clk) disable iff (!rst_n)
      stats_regs_zone_valid |-> stats_regs_zone_frame == $past(
      stats_regs_zone_frame
  ) + 1'b1)
  else $error("zone frame number skipped");

  assert property (@(posedge clk) disable iff (!rst_n) stats_regs_zone_frame <= complete_q)
  else $error("zone bank handed over ahead of its frame");

  // tile rows
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_move && fg && tile_rows_q |-> tile_col[5:3] < tile_word_q)
  else $error("count added to a tile row being written");

  // frame completion
  assert property (@(posedge clk) disable iff (!rst_n) wb_pending_q != '1 && mw_pending_q != '1)
  else $error("frame completion count overflow");

  // fields not checked here
  logic unused_fields;
  assign unused_fields = ^{wb_stats_closed, mw_stats_frame_done, morph_stats_pix.cls, eng_snap,
      tile_col[2:0]};

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_stats egb_stats_chk #(
    .SKID_DEPTH  (SKID_DEPTH),
    .SKID_COUNT_W(SKID_COUNT_W)
) u_stats_chk (.*);

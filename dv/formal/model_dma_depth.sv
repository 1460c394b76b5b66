`timescale 1ns / 1ps
module model_dma_depth #(
    parameter int unsigned FRAME_WIDTH = 64,
    parameter int unsigned FRAME_LINES = 1,
    parameter int unsigned BASE_W = 7,
    parameter int unsigned FETCH_WIDTH = 66,
    parameter int unsigned FETCH_OUTSTANDING = 2,
    parameter int unsigned FETCH_BURST_BEATS = egb_pkg::BURST_MAX_BEATS,
    parameter int unsigned WB_CREDITS = 64,
    parameter int unsigned WB_BUF_WORDS = 64,
    parameter int unsigned WB_WRITES_MAX = 16,
    parameter int unsigned WB_AWQ_DEPTH = 64
);
  import egb_pkg::*;

  localparam int unsigned FRAMES_WANTED = 3;
  localparam int unsigned CYCLE_LIMIT = 1000;

  logic clk = 1'b0;
  logic start;
  logic rvalid;
  logic bvalid;
  int unsigned cycle = 0;
  int unsigned closed = 0;

  always #1 clk = !clk;

  // every input as early as the environment allows: no wait on any channel, no cut, no bypass
  model_dma_fv #(
      .FETCH_OUTSTANDING(FETCH_OUTSTANDING),
      .FETCH_BURST_BEATS(FETCH_BURST_BEATS),
      .MAX_WIDTH        (FETCH_WIDTH),
      .FRAME_MIN_WIDTH  (FRAME_WIDTH),
      .FRAME_MAX_WIDTH  (FRAME_WIDTH),
      .MAX_LINES        (FRAME_LINES),
      .BASE_W           (BASE_W),
      .WB_CREDITS       (WB_CREDITS),
      .WB_BUF_WORDS     (WB_BUF_WORDS),
      .WB_WRITES_MAX    (WB_WRITES_MAX),
      .WB_AWQ_DEPTH     (WB_AWQ_DEPTH)
  ) dut (
      .clk         (clk),
      .reset       (1'b0),
      .watch_choice('0),
      .start       (start),
      .start_bypass(1'b0),
      .run_length  ('0),
      .start_base  ('0),
      .start_width (COORD_W'(FRAME_WIDTH)),
      .start_height(COORD_W'(FRAME_LINES)),
      .cut         (1'b0),
      .cut_recs    ('0),
      .cut_half    (1'b0),
      .eng_take    (1'b1),
      .eng_cut     (1'b0),
      .eng_send    (1'b1),
      .arready     (1'b1),
      .rvalid      (rvalid),
      .rresp       ('0),
      .awready     (1'b1),
      .wready      (1'b1),
      .bvalid      (bvalid),
      .bresp       ('0)
  );

  // the environment's own rules for a start, and the memory's answers as soon as they are owed
  assign start = dut.rst_n && (!dut.fc_open_q || dut.last_taken_one) &&
      (3'(dut.start_id_q - dut.close_id_q) < 3'(4));
  assign rvalid = (dut.mem_bursts_q != '0);
  assign bvalid = (dut.mem_b_owed_q != '0);

  always_ff @(posedge clk) begin
    if (dut.rst_n) begin
      cycle <= cycle + 1;
      if (dut.closed_pulse) begin
        $display("frame %0d closed at clock %0d after reset", closed, cycle + 1);
        closed <= closed + 1;
        if (closed + 1 == FRAMES_WANTED) begin
          $display("%0d frames of %0d by %0d closed in %0d clocks", FRAMES_WANTED, FRAME_WIDTH,
                   FRAME_LINES, cycle + 1);
          $finish;
        end
      end
      if (cycle == CYCLE_LIMIT) begin
        $error("%0d frames not closed within %0d clocks", FRAMES_WANTED, CYCLE_LIMIT);
        $finish;
      end
    end
  end

endmodule

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_morph_chk
  import egb_pkg::*;
  import egb_morph_pkg::*;
#(
    parameter int unsigned PASSES    = 4,
    parameter int unsigned RAM_DEPTH = 60,
    parameter int unsigned ADDR_W    = 6,
    parameter int unsigned SKID_DEPTH   = 2,
    parameter int unsigned SKID_COUNT_W = 2
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               cls_morph_valid,
    input logic                               morph_cls_ready,
    input egb_class_t                         cls_morph_pix,
    input egb_snap_t       [             1:0] eng_snap,
    input logic                               morph_stats_valid,
    input logic                               stats_morph_ready,
    input egb_mask_pix_t                      morph_stats_pix,
    input logic                               morph_idle,
    input logic            [        PASSES:0] pass_valid,
    input logic            [        PASSES:0] pass_ready,
    input egb_morph_word_t [        PASSES:0] pass_word,
    input logic            [      PASSES-1:0] pass_ram_req,
    input logic            [      PASSES-1:0] pass_ram_write,
    input logic            [      ADDR_W-1:0] pass_ram_addr    [PASSES],
    input logic                               in_valid,
    input logic                               in_ready,
    input egb_class_t                         in_pix,
    input logic            [SKID_COUNT_W-1:0] in_count
);

  localparam int unsigned FRAMES = 8;
  localparam int unsigned FRAME_W = $clog2(FRAMES);

  typedef struct packed {
    logic               lone;
    logic               parity;
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
  } frame_t;

  logic in_take;
  logic in_frame_enter;
  logic [SKID_COUNT_W-1:0] in_count_model_q;
  logic out_take;

  // frames between the two ports, in order
  frame_t frame_q[FRAMES];
  logic [FRAME_W-1:0] frame_head_q;
  logic [FRAME_W-1:0] frame_tail_q;
  logic [FRAME_W:0] frame_count_q;
  frame_t frame_head;
  logic in_open_q;
  logic in_seen_q;
  logic [FRAME_SEQ_W-1:0] in_seq_q;
  logic [COORD_W-1:0] in_x_q;
  logic [COORD_W-1:0] in_line_q;
  logic [COORD_W-1:0] out_x_q;
  logic [COORD_W-1:0] out_line_q;
  logic out_frame_done;

  assign in_take = cls_morph_valid && morph_cls_ready;
  assign in_frame_enter = in_take && !in_open_q;
  assign out_take = morph_stats_valid && stats_morph_ready;
  assign frame_head = frame_q[frame_head_q];
  assign out_frame_done = out_take && (morph_stats_pix.cut || morph_stats_pix.eof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_head_q <= '0;
      frame_tail_q <= '0;
      frame_count_q <= '0;
      in_open_q <= 1'b0;
      in_seen_q <= 1'b0;
      in_seq_q <= '0;
      in_x_q <= '0;
      in_line_q <= '0;
      out_x_q <= '0;
      out_line_q <= '0;
    end else begin
      // a cut marker with no frame open is a frame of its own
      if (in_frame_enter) begin
        frame_q[frame_tail_q] <= '{
            lone: cls_morph_pix.cut,
            parity: cls_morph_pix.parity,
            width: eng_snap[cls_morph_pix.parity].cfg.width,
            height: eng_snap[cls_morph_pix.parity].cfg.height
        };
        frame_tail_q <= frame_tail_q + 1'b1;
        in_seen_q <= 1'b1;
        in_seq_q <= eng_snap[cls_morph_pix.parity].seq;
      end
      frame_count_q <= frame_count_q + (FRAME_W + 1)'(in_frame_enter)
          - (FRAME_W + 1)'(out_frame_done);
      if (out_frame_done) begin
        frame_head_q <= frame_head_q + 1'b1;
      end

      if (in_take) begin
        in_open_q <= !(cls_morph_pix.cut || cls_morph_pix.eof);
        if (!cls_morph_pix.cut) begin
          in_x_q <= cls_morph_pix.eol ? '0 : cls_morph_pix.x + 1'b1;
          in_line_q <= cls_morph_pix.eol ? cls_morph_pix.line + 1'b1 : cls_morph_pix.line;
        end
      end

      if (out_take) begin
        if (morph_stats_pix.cut || morph_stats_pix.eof) begin
          out_x_q <= '0;
          out_line_q <= '0;
        end else if (morph_stats_pix.eol) begin
          out_x_q <= '0;
          out_line_q <= out_line_q + 1'b1;
        end else begin
          out_x_q <= out_x_q + 1'b1;
        end
      end
    end
  end

  // stream rules on both ports
  assert property (@(posedge clk) disable iff (!rst_n)
      cls_morph_valid && !morph_cls_ready |=> cls_morph_valid && $stable(
      cls_morph_pix
  ))
  else $error("input beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      morph_stats_valid && !stats_morph_ready |=> morph_stats_valid && $stable(
      morph_stats_pix
  ))
  else $error("output beat changed before it was taken");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !morph_stats_valid && (in_count == '0))
  else $error("output valid or input beat held in reset");

  // input skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_model_q <= '0;
    end else begin
      in_count_model_q <= in_count_model_q + SKID_COUNT_W'(cls_morph_valid && morph_cls_ready)
          - SKID_COUNT_W'(in_valid && in_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (in_count <= SKID_COUNT_W'(SKID_DEPTH)) && (in_count == in_count_model_q))
  else $error("input skid buffer overflow or count differs from beats in and out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (morph_cls_ready == (in_count != SKID_COUNT_W'(SKID_DEPTH))) && (in_valid == (in_count != '0)))
  else $error("input ready or valid not formed from the skid buffer count");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_pix
  ))
  else $error("input skid buffer head changed before it was taken");

  for (genvar stage = 0; stage <= PASSES; stage++) begin : g_stage
    assert property (@(posedge clk) disable iff (!rst_n)
        pass_valid[stage] && !pass_ready[stage] |=> pass_valid[stage] &&
        $stable(
        pass_word[stage]
    ))
    else $error("word between passes changed before it was taken");
  end

  // input framing as the engine issues it
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && !cls_morph_pix.cut |-> (cls_morph_pix.sof == !in_open_q) &&
      (cls_morph_pix.sof || ((cls_morph_pix.x == in_x_q) && (cls_morph_pix.line == in_line_q))))
  else $error("input pixel out of raster order");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && !cls_morph_pix.cut && !cls_morph_pix.sof |->
      (cls_morph_pix.eol == (cls_morph_pix.x == frame_q[frame_tail_q-1'b1].width - 1'b1)) &&
      (cls_morph_pix.eof == (cls_morph_pix.eol &&
      (cls_morph_pix.line == frame_q[frame_tail_q-1'b1].height - 1'b1))))
  else $error("input line or frame length differs from the snapshot");

  // the sequence number only wraps onto the last frame across a bypass run, and the first model
  // frame after a bypass run invalidates the model, so such a frame is left out here
  assert property (@(posedge clk) disable iff (!rst_n)
      in_frame_enter && cls_morph_pix.cut |->
      !in_seen_q || (eng_snap[cls_morph_pix.parity].seq != in_seq_q) ||
      eng_snap[cls_morph_pix.parity].invalidate)
  else $error("cut marker for a frame that has already entered");

  // output pixel counts per line and frame
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> frame_count_q != '0)
  else $error("output beat with no frame taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && (frame_count_q != '0) |-> (morph_stats_pix.parity == frame_head.parity) &&
      (!frame_head.lone || morph_stats_pix.cut))
  else $error("output beat of the wrong frame, or a pixel of a frame that entered as a cut marker");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && !morph_stats_pix.cut |->
      (morph_stats_pix.x == out_x_q) && (morph_stats_pix.line == out_line_q) &&
      (morph_stats_pix.sof == ((out_x_q == '0) && (out_line_q == '0))) &&
      (morph_stats_pix.eol == (out_x_q == frame_head.width - 1'b1)) &&
      (morph_stats_pix.eof == (morph_stats_pix.eol && (out_line_q == frame_head.height - 1'b1))) &&
      (morph_stats_pix.cls != 2'd3))
  else $error("output pixel out of place or with wrong flags");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && morph_stats_pix.cut |->
      !morph_stats_pix.sof && !morph_stats_pix.eol && !morph_stats_pix.eof &&
      (morph_stats_pix.x == '0) && (morph_stats_pix.line == '0) &&
      (morph_stats_pix.cls == CLASS_BG))
  else $error("cut marker with pixel fields");

  assert property (@(posedge clk) disable iff (!rst_n) frame_count_q <= (FRAME_W + 1)'(FRAMES - 1))
  else $error("checker frame queue overflow");

  // idle means empty from port to port
  assert property (@(posedge clk) disable iff (!rst_n)
      morph_idle |-> !morph_stats_valid && !in_open_q && (frame_count_q == '0))
  else $error("idle while a frame is held");

  // line buffers, one read then one write of the same word, words in order
  for (genvar pass = 0; pass < PASSES; pass++) begin : g_lines
    logic read_open_q;
    logic [ADDR_W-1:0] read_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_open_q <= 1'b0;
        read_addr_q <= '0;
      end else if (pass_ram_req[pass]) begin
        read_open_q <= !pass_ram_write[pass];
        if (!pass_ram_write[pass]) begin
          read_addr_q <= pass_ram_addr[pass];
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        pass_ram_req[pass] |-> pass_ram_addr[pass] < ADDR_W'(RAM_DEPTH))
    else $error("line buffer address beyond the buffer");

    assert property (@(posedge clk) disable iff (!rst_n)
        pass_ram_req[pass] && pass_ram_write[pass] |->
        read_open_q && (pass_ram_addr[pass] == read_addr_q))
    else $error("line buffer written without reading that word first");

    assert property (@(posedge clk) disable iff (!rst_n)
        pass_ram_req[pass] && !pass_ram_write[pass] |->
        !read_open_q && ((pass_ram_addr[pass] == '0) ||
        (pass_ram_addr[pass] == read_addr_q + 1'b1)))
    else $error("line buffer words out of order");
  end

endmodule

bind egb_morph egb_morph_chk #(
    .PASSES   (PASSES),
    .RAM_DEPTH(RAM_DEPTH),
    .ADDR_W   (ADDR_W),
    .SKID_DEPTH  (SKID_DEPTH),
    .SKID_COUNT_W(SKID_COUNT_W)
) u_morph_chk (.*);

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_shadow_chk
  import egb_pkg::*;
#(
    parameter int unsigned RAM_DEPTH    = 768,
    parameter int unsigned ADDR_W       = 10,
    parameter int unsigned OUT_DEPTH    = 16,
    parameter int unsigned OUT_COUNT_W  = 5,
    parameter int unsigned SKID_DEPTH   = 2,
    parameter int unsigned SKID_COUNT_W = 2
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           res_shadow_valid,
    input logic                           shadow_res_ready,
    input egb_result_t                    res_shadow_result,
    input egb_snap_t   [             1:0] eng_snap,
    input logic                           shadow_morph_valid,
    input logic                           morph_shadow_ready,
    input egb_class_t                     shadow_morph_pix,
    input logic                           shadow_idle,
    input logic                           ram_req,
    input logic                           wr_valid_q,
    input logic        [      ADDR_W-1:0] ram_addr,
    input logic                           out_push,
    input logic                           out_push_ready,
    input logic        [             1:0] queue_count_q,
    input logic        [ OUT_COUNT_W-1:0] pending_q,
    input logic                           in_valid,
    input logic                           in_ready,
    input egb_result_t                    in_result,
    input logic        [SKID_COUNT_W-1:0] in_count
);

  localparam int unsigned FRAMES = 8;
  localparam int unsigned FRAME_W = $clog2(FRAMES);

  typedef struct packed {
    logic [COORD_W-1:0] width;
    logic [COORD_W-1:0] height;
  } frame_t;

  logic in_take;
  logic out_take;
  logic in_frame_enter;
  logic [SKID_COUNT_W-1:0] in_count_model_q;

  // frames between the two ports, in order
  frame_t frame_q[FRAMES];
  logic [FRAME_W-1:0] frame_head_q;
  logic [FRAME_W-1:0] frame_tail_q;
  logic [FRAME_W:0] frame_count_q;
  frame_t frame_head;
  frame_t frame_tail;
  logic in_open_q;
  logic [COORD_W-1:0] in_x_q;
  logic [COORD_W-1:0] in_line_q;
  logic [COORD_W-1:0] out_x_q;
  logic [COORD_W-1:0] out_line_q;
  logic out_frame_done;

  // line buffer words in order
  logic read_seen_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic write_seen_q;
  logic [ADDR_W-1:0] write_addr_q;

  assign in_take = res_shadow_valid && shadow_res_ready;
  assign out_take = shadow_morph_valid && morph_shadow_ready;
  assign in_frame_enter = in_take && !in_open_q;
  assign frame_head = frame_q[frame_head_q];
  assign frame_tail = frame_q[frame_tail_q-1'b1];
  assign out_frame_done = out_take && (shadow_morph_pix.cut || shadow_morph_pix.eof);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_head_q <= '0;
      frame_tail_q <= '0;
      frame_count_q <= '0;
      in_open_q <= 1'b0;
      in_x_q <= '0;
      in_line_q <= '0;
      out_x_q <= '0;
      out_line_q <= '0;
      read_seen_q <= 1'b0;
      read_addr_q <= '0;
      write_seen_q <= 1'b0;
      write_addr_q <= '0;
    end else begin
      // a marker with no pixel before it is a frame of its own
      if (in_frame_enter) begin
        frame_q[frame_tail_q] <= '{
            width: eng_snap[res_shadow_result.parity].cfg.width,
            height: eng_snap[res_shadow_result.parity].cfg.height
        };
        frame_tail_q <= frame_tail_q + 1'b1;
      end
      frame_count_q <= frame_count_q + (FRAME_W + 1)'(in_frame_enter)
          - (FRAME_W + 1)'(out_frame_done);
      if (out_frame_done) begin
        frame_head_q <= frame_head_q + 1'b1;
      end

      if (in_take) begin
        in_open_q <= !(res_shadow_result.cut || res_shadow_result.eof);
        if (!res_shadow_result.cut) begin
          in_x_q <= res_shadow_result.eol ? '0 : res_shadow_result.x + 1'b1;
          in_line_q <= res_shadow_result.eol ? res_shadow_result.line + 1'b1
              : res_shadow_result.line;
        end
      end

      if (out_take) begin
        if (shadow_morph_pix.cut || shadow_morph_pix.eof) begin
          out_x_q <= '0;
          out_line_q <= '0;
        end else if (shadow_morph_pix.eol) begin
          out_x_q <= '0;
          out_line_q <= out_line_q + 1'b1;
        end else begin
          out_x_q <= out_x_q + 1'b1;
        end
      end

      if (ram_req && !wr_valid_q) begin
        read_seen_q <= 1'b1;
        read_addr_q <= ram_addr;
      end
      if (ram_req && wr_valid_q) begin
        write_seen_q <= 1'b1;
        write_addr_q <= ram_addr;
      end
    end
  end

  // stream rules on both ports
  assert property (@(posedge clk) disable iff (!rst_n)
      res_shadow_valid && !shadow_res_ready |=> res_shadow_valid && $stable(
      res_shadow_result
  ))
  else $error("input beat changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_morph_valid && !morph_shadow_ready |=> shadow_morph_valid && $stable(
      shadow_morph_pix
  ))
  else $error("output beat changed before it was taken");

  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !shadow_morph_valid && (in_count == '0))
  else $error("valid or beat held in reset");

  // input skid buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_model_q <= '0;
    end else begin
      in_count_model_q <= in_count_model_q + SKID_COUNT_W'(res_shadow_valid && shadow_res_ready)
          - SKID_COUNT_W'(in_valid && in_ready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (in_count <= SKID_COUNT_W'(SKID_DEPTH)) && (in_count == in_count_model_q))
  else $error("input skid buffer overflow or count differs from beats in and out");

  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_res_ready == (in_count != SKID_COUNT_W'(SKID_DEPTH))) && (in_valid == (in_count != '0)))
  else $error("input ready or valid not formed from the skid buffer count");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_result
  ))
  else $error("input skid buffer head changed before it was taken");

  // input framing as the engine issues it
  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && !res_shadow_result.cut |-> (res_shadow_result.sof == !in_open_q) &&
      (res_shadow_result.sof ||
      ((res_shadow_result.x == in_x_q) && (res_shadow_result.line == in_line_q))))
  else $error("input pixel out of raster order");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_take && !res_shadow_result.cut && !res_shadow_result.sof |->
      (res_shadow_result.eol == (res_shadow_result.x == frame_tail.width - 1'b1)) &&
      (res_shadow_result.eof == (res_shadow_result.eol &&
      (res_shadow_result.line == frame_tail.height - 1'b1))))
  else $error("input line or frame length differs from the snapshot");

  // output pixel counts per line and frame
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> frame_count_q != '0)
  else $error("output beat with no frame taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && !shadow_morph_pix.cut |->
      (shadow_morph_pix.x == out_x_q) && (shadow_morph_pix.line == out_line_q) &&
      (shadow_morph_pix.sof == ((out_x_q == '0) && (out_line_q == '0))) &&
      (shadow_morph_pix.eol == (out_x_q == frame_head.width - 1'b1)) &&
      (shadow_morph_pix.eof == (shadow_morph_pix.eol &&
      (out_line_q == frame_head.height - 1'b1))))
  else $error("output pixel out of place or with wrong flags");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && !shadow_morph_pix.cut |->
      (!shadow_morph_pix.shadow || shadow_morph_pix.fg) &&
      (!shadow_morph_pix.fg || !shadow_morph_pix.pad))
  else $error("shadow without foreground, or foreground on padding");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_take && shadow_morph_pix.cut |->
      !shadow_morph_pix.sof && !shadow_morph_pix.eol && !shadow_morph_pix.eof &&
      !shadow_morph_pix.pad && (shadow_morph_pix.x == '0) && (shadow_morph_pix.line == '0) &&
      !shadow_morph_pix.fg && !shadow_morph_pix.shadow)
  else $error("cut marker with pixel fields");

  assert property (@(posedge clk) disable iff (!rst_n) frame_count_q <= (FRAME_W + 1)'(FRAMES - 1))
  else $error("checker frame queue overflow");

  // idle means empty from port to port
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_idle |-> !shadow_morph_valid && !in_open_q && (frame_count_q == '0))
  else $error("idle while a frame is held");

  // output queue and its credits
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= OUT_COUNT_W'(OUT_DEPTH))
  else $error("more outputs in flight than the queue holds");

  // line buffer, words read and written in order
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= 2'd2)
  else $error("read queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) ram_req |-> ram_addr < ADDR_W'(RAM_DEPTH))
  else $error("line buffer address beyond the buffer");

  assert property (@(posedge clk) disable iff (!rst_n)
      ram_req && !wr_valid_q && read_seen_q |->
      (ram_addr == '0) || (ram_addr == read_addr_q + 1'b1))
  else $error("line buffer reads out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      ram_req && wr_valid_q && write_seen_q |->
      (ram_addr == '0) || (ram_addr == write_addr_q + 1'b1))
  else $error("line buffer writes out of order");

endmodule

bind egb_shadow egb_shadow_chk #(
    .RAM_DEPTH   (RAM_DEPTH),
    .ADDR_W      (ADDR_W),
    .OUT_DEPTH   (OUT_DEPTH),
    .OUT_COUNT_W (OUT_COUNT_W),
    .SKID_DEPTH  (SKID_DEPTH),
    .SKID_COUNT_W(SKID_COUNT_W)
) u_shadow_chk (.*);

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_top_chk
  import egb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic out_video_valid,
    input logic denoise_video_valid,
    input logic out_eof,
    input logic denoise_fc_eof,
    input logic fc_out_valid,
    input logic fork_denoise_valid
);

  // bypass and model frames never share the output port
  assert property (@(posedge clk) disable iff (!rst_n) !(out_video_valid && denoise_video_valid))
  else $error("bypass beat and blender beat at once");

  assert property (@(posedge clk) disable iff (!rst_n) !(out_eof && denoise_fc_eof))
  else $error("two ends of frame at once");

  assert property (@(posedge clk) disable iff (!rst_n) !(fc_out_valid && denoise_video_valid))
  else $error("bypass pixel while the blender sends");

  assert property (@(posedge clk) disable iff (!rst_n) !(fc_out_valid && fork_denoise_valid))
  else $error("bypass pixel while engine results wait for the blender");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_top egb_top_chk u_top_chk (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .out_video_valid    (out_video_valid),
    .denoise_video_valid(denoise_video_valid),
    .out_eof            (out_eof),
    .denoise_fc_eof     (denoise_fc_eof),
    .fc_out_valid       (fc_out_valid),
    .fork_denoise_valid (fork_denoise_valid)
);

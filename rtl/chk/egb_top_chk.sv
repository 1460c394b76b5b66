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
    input logic fc_out_ready,
    input logic fc_out_sof,
    input logic fc_eng_valid,
    input logic fc_eng_ready,
    input logic fc_eng_sof,
    input logic fork_denoise_valid,
    input logic out_idle,
    input logic denoise_idle,
    input logic eng_fc_idle,
    input logic fc_regs_frame_done,
    input logic model_write_error,
    input logic wb_stats_closed,
    input logic regs_write_error,
    input logic eng_issue_pixel,
    input logic [COORD_W-1:0] eng_issue_line,
    input logic eng_issue_map_init,
    input logic [MAX_HEIGHT-1:0] map_bits,
    input logic s_axis_video_tready,
    input logic s_axis_short_tready,
    input logic hdr_fc_valid,
    input logic hdr_fc_sof_held,
    input logic fc_hdr_ready
);

  localparam int unsigned LINE_SPAN = 2 ** COORD_W;

  logic [FRAME_SEQ_W-1:0] started_q;
  logic [FRAME_SEQ_W-1:0] done_q;
  logic bypass_last_q;
  logic bypass_first;
  logic model_after_bypass;

  // both input streams ready exactly while the block is out of reset; the first edge of a
  // run is left out, as a random start state can hold the synchronized reset low from it
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_video_tready && s_axis_short_tready)
  else $error("input stream not ready out of reset");

  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !s_axis_video_tready && !s_axis_short_tready)
  else $error("input stream ready during reset");

  // the merge output is never stalled
  assert property (@(posedge clk) disable iff (!rst_n) hdr_fc_valid |-> fc_hdr_ready)
  else $error("merged beat sent to a frame controller that is not ready");

  assert property (@(posedge clk) disable iff (!rst_n) hdr_fc_sof_held |-> !hdr_fc_valid)
  else $error("start of frame held while the merge sends a beat");

  // bypass and model frames never share the output port
  assert property (@(posedge clk) disable iff (!rst_n) !(out_video_valid && denoise_video_valid))
  else $error("bypass beat and blender beat at once");

  assert property (@(posedge clk) disable iff (!rst_n) !(out_eof && denoise_fc_eof))
  else $error("two ends of frame at once");

  assert property (@(posedge clk) disable iff (!rst_n) !(fc_out_valid && denoise_video_valid))
  else $error("bypass pixel while the blender sends");

  assert property (@(posedge clk) disable iff (!rst_n) !(fc_out_valid && fork_denoise_valid))
  else $error("bypass pixel while engine results wait for the blender");

  // frames whose first pixel left the frame controller, and frames done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      done_q <= '0;
      bypass_last_q <= 1'b0;
    end else begin
      if (fc_out_valid && fc_out_ready && fc_out_sof) begin
        started_q <= started_q + 1'b1;
        bypass_last_q <= 1'b1;
      end else if (fc_eng_valid && fc_eng_ready && fc_eng_sof) begin
        started_q <= started_q + 1'b1;
        bypass_last_q <= 1'b0;
      end
      if (fc_regs_frame_done) begin
        done_q <= done_q + 1'b1;
      end
    end
  end

  // drain before a bypass frame and before the first model frame after a bypass run
  assign bypass_first = fc_out_valid && fc_out_sof;
  assign model_after_bypass = fc_eng_valid && fc_eng_sof && bypass_last_q;

  assert property (@(posedge clk) disable iff (!rst_n) bypass_first |-> eng_fc_idle && denoise_idle)
  else $error("bypass frame started with the engine or the blender busy");

  assert property (@(posedge clk) disable iff (!rst_n) bypass_first |-> out_idle)
  else $error("bypass frame started with the output stage busy");

  assert property (@(posedge clk) disable iff (!rst_n) bypass_first |-> started_q == done_q)
  else $error("bypass frame started before every earlier frame was done");

  assert property (@(posedge clk) disable iff (!rst_n) model_after_bypass |-> out_idle)
  else $error("model frame after a bypass run started with the output stage busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      model_after_bypass |-> eng_fc_idle && denoise_idle)
  else $error("model frame after a bypass run started with the engine or the blender busy");

  assert property (@(posedge clk) disable iff (!rst_n) model_after_bypass |-> started_q == done_q)
  else $error("model frame after a bypass run started before every earlier frame was done");

  // write errors of every closed frame counted before FRAME_DONE
  int unsigned write_errors_taken_q;
  int unsigned write_errors_closed_q;
  int unsigned write_errors_counted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_errors_taken_q   <= 0;
      write_errors_closed_q  <= 0;
      write_errors_counted_q <= 0;
    end else begin
      write_errors_taken_q   <= write_errors_taken_q + int'(model_write_error);
      write_errors_counted_q <= write_errors_counted_q + int'(regs_write_error);
      if (wb_stats_closed) begin
        write_errors_closed_q <= write_errors_taken_q + int'(model_write_error);
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_regs_frame_done |-> write_errors_counted_q >= write_errors_closed_q)
  else $error("FRAME_DONE raised before every write error of the closed frames was counted");

  // map bit of every pixel issued from the engine's skid, lines past the map read as set
  logic [LINE_SPAN-1:0] map_span;
  logic issue_map_bit;

  assign map_span = {{(LINE_SPAN - MAX_HEIGHT) {1'b1}}, map_bits};
  assign issue_map_bit = map_span[eng_issue_line];

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_issue_pixel |-> eng_issue_map_init == issue_map_bit)
  else $error("pixel issued with a map bit other than its line's");

  // bypass frames reach only the output stage and model frames only the blender
  assert property (@(posedge clk) disable iff (!rst_n) out_idle || denoise_idle)
  else $error("output stage and blender hold beats at once");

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
    .fc_out_ready       (fc_out_ready),
    .fc_out_sof         (fc_out_pix.sof),
    .fc_eng_valid       (fc_eng_valid),
    .fc_eng_ready       (fc_eng_ready),
    .fc_eng_sof         (fc_eng_pix.sof && !fc_eng_pix.cut),
    .fork_denoise_valid (fork_denoise_valid),
    .out_idle           (out_idle),
    .denoise_idle       (denoise_idle),
    .eng_fc_idle        (eng_fc_idle),
    .fc_regs_frame_done (fc_regs_frame_done),
    .model_write_error  (m_axi_model_bvalid && m_axi_model_bready && m_axi_model_bresp[1]),
    .wb_stats_closed    (wb_stats_closed),
    .regs_write_error   (regs_events.write_error),
    .eng_issue_pixel    (u_engine.fc_skid_take && !u_engine.fc_skid_entry.cut),
    .eng_issue_line     (u_engine.fc_skid_entry.line),
    .eng_issue_map_init (u_engine.fc_skid_map_init),
    .map_bits           (u_frame_ctrl.u_line_map.map_q),
    .s_axis_video_tready(s_axis_video_tready),
    .s_axis_short_tready(s_axis_short_tready),
    .hdr_fc_valid       (hdr_fc_valid),
    .hdr_fc_sof_held    (hdr_fc_sof_held),
    .fc_hdr_ready       (fc_hdr_ready)
);

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_engine_chk
  import egb_pkg::*;
  import egb_engine_pkg::*;
#(
    parameter  int unsigned WB_CREDITS   = 128,
    parameter  int unsigned OUT_CREDITS  = 64,
    parameter  int unsigned FLIGHT_W     = 5,
    localparam int unsigned WB_CREDIT_W  = $clog2(WB_CREDITS + 1),
    localparam int unsigned OUT_CREDIT_W = $clog2(OUT_CREDITS + 1)
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               fc_eng_valid,
    input logic                                               fc_eng_ready,
    input egb_pix_t                                           fc_eng_pix,
    input logic                                               fc_eng_map_valid,
    input logic                                               fc_eng_map_invalidate,
    input logic              [     COORD_W-1:0]               fc_eng_map_line,
    input logic                                               fetch_eng_valid,
    input logic                                               fetch_eng_ready,
    input logic                                               fc_skid_valid,
    input logic                                               fc_skid_take,
    input egb_pix_t                                           fc_skid_entry,
    input logic              [             1:0]               fc_skid_count,
    input logic                                               skid_map_read_q,
    input logic              [             1:0][ COORD_W-1:0] skid_map_line_q,
    input logic                                               fetch_skid_valid,
    input logic                                               fetch_skid_take,
    input logic                                               fetch_skid_drop,
    input egb_fetch_rec_t                                     fetch_skid_rec,
    input logic              [             1:0]               fetch_skid_count,
    input logic                                               fetch_cut_late_q,
    input logic                                               eng_fc_sof,
    input logic                                               issue_sof,
    input logic                                               eng_wb_valid,
    input egb_wb_rec_t                                        eng_wb_rec,
    input logic                                               eng_out_valid,
    input egb_result_t                                        eng_out_result,
    input logic                                               eng_trk_valid,
    input egb_track_sample_t                                  eng_trk_sample,
    input logic                                               trk_eng_ready,
    input logic                                               hold_valid_q,
    input logic              [ WB_CREDIT_W-1:0]               wb_credit_q,
    input logic              [OUT_CREDIT_W-1:0]               out_credit_q,
    input logic                                               wb_credit_one_q,
    input logic                                               out_credit_one_q,
    input logic                                               out_credit_two_q,
    input logic              [             1:0][FLIGHT_W-1:0] flight_q,
    input logic              [             1:0]               flight_empty_q,
    input logic                                               wb_spend,
    input logic              [             1:0]               out_spend,
    input egb_engine_const_t [             1:0]               const_q,
    input logic                                               const_pending_q,
    input logic                                               const_parity_q,
    input logic                                               valid_s0,
    // only the parity, cut flag and line of the stage 0 beat are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input egb_engine_beat_t                                   beat_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    input egb_gain_t                                          gain_q,
    input logic              [      GAIN_W-1:0]               gain_s0
);

  localparam int unsigned KEY_W = 2 * WEIGHT_W + VAR12_W;

  // the means and most constants play no part in these checks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic model_legal(input egb_pix_model_t model,
                                       input egb_engine_const_t limits);
    logic [ WEIGHT_W:0] sum01;
    logic [  VAR_W-1:0] ceil0;
    logic [VAR12_W-1:0] ceil12;
    // the floor wins over a lower ceiling
    ceil0  = (limits.var_ceil < limits.var_floor) ? limits.var_floor : limits.var_ceil;
    ceil12 = (limits.var12_ceil < limits.var12_floor) ? limits.var12_floor : limits.var12_ceil;
    sum01  = {1'b0, model.w0} + {1'b0, model.w1};
    if (sum01 > {1'b0, WEIGHT_ONE}) begin
      return 1'b0;
    end
    if ((model.var0 < limits.var_floor) || (model.var0 > ceil0)) begin
      return 1'b0;
    end
    if ((model.w1 != '0) && ((model.var1 < limits.var12_floor) || (model.var1 > ceil12))) begin
      return 1'b0;
    end
    if ((sum01 != {1'b0, WEIGHT_ONE})
        && ((model.var2 < limits.var12_floor) || (model.var2 > ceil12))) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // slot r + 1 may follow slot r when w_r^2 * u_(r+1) >= w_(r+1)^2 * u_r, empty slots last
  function automatic logic in_order(
      input logic [WEIGHT_W-1:0] weight_a, input logic [VAR12_W-1:0] var_a,
      input logic [WEIGHT_W-1:0] weight_b, input logic [VAR12_W-1:0] var_b);
    logic [KEY_W-1:0] key_a;
    logic [KEY_W-1:0] key_b;
    if (weight_b == '0) begin
      return 1'b1;
    end
    if (weight_a == '0) begin
      return 1'b0;
    end
    key_a = KEY_W'(weight_a) * KEY_W'(weight_a) * KEY_W'(var_b);
    key_b = KEY_W'(weight_b) * KEY_W'(weight_b) * KEY_W'(var_a);
    return key_a >= key_b;
  endfunction

  // slot 0 is read at the precision of slots 1 and 2
  function automatic logic model_sorted(input egb_pix_model_t model,
                                        input egb_engine_const_t limits);
    logic [WEIGHT_W-1:0] weight2;
    logic [VAR0_W-VAR_PROMOTE:0] rounded0;
    logic [VAR12_W-1:0] coarse0;
    weight2  = WEIGHT_ONE - model.w0 - model.w1;
    rounded0 = (VAR0_W - VAR_PROMOTE + 1)'(model.var0 >> VAR_PROMOTE);
    if (model.var0[VAR_PROMOTE-1] && ((|model.var0[VAR_PROMOTE-2:0]) || rounded0[0])) begin
      rounded0 = rounded0 + 1'b1;
    end
    if (rounded0 > (VAR0_W - VAR_PROMOTE + 1)'(limits.var12_ceil)) begin
      rounded0 = (VAR0_W - VAR_PROMOTE + 1)'(limits.var12_ceil);
    end
    if (rounded0 < (VAR0_W - VAR_PROMOTE + 1)'(limits.var12_floor)) begin
      rounded0 = (VAR0_W - VAR_PROMOTE + 1)'(limits.var12_floor);
    end
    coarse0 = rounded0[VAR12_W-1:0];
    return in_order(
        model.w0, coarse0, model.w1, model.var1
    ) && in_order(
        model.w1, model.var1, weight2, model.var2
    );
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic record_written;
  egb_engine_const_t wb_const;
  logic [WB_CREDIT_W:0] wb_credit_next;
  logic [OUT_CREDIT_W:0] out_credit_next;

  assign record_written = eng_wb_valid && !eng_wb_rec.cut;
  assign wb_const = const_q[eng_wb_rec.parity];
  assign wb_credit_next = (WB_CREDIT_W + 1)'(wb_credit_q) - (WB_CREDIT_W + 1)'(wb_spend);
  assign out_credit_next = (OUT_CREDIT_W + 1)'(out_credit_q) - (OUT_CREDIT_W + 1)'(out_spend);

  // written records
  assert property (@(posedge clk) disable iff (!rst_n) record_written |-> model_legal(
      eng_wb_rec.rec.pix0, wb_const
  ) && model_legal(
      eng_wb_rec.rec.pix1, wb_const
  ))
  else $error("record written with weights above one or a variance outside its limits");

  assert property (@(posedge clk) disable iff (!rst_n) record_written |-> model_sorted(
      eng_wb_rec.rec.pix0, wb_const
  ) && model_sorted(
      eng_wb_rec.rec.pix1, wb_const
  ))
  else $error("record written out of w/sigma order");

  assert property (@(posedge clk) disable iff (!rst_n)
      record_written |-> eng_wb_rec.rec.reserved == '0)
  else $error("reserved record bits set");

  assert property (@(posedge clk) disable iff (!rst_n)
      eng_wb_valid && eng_wb_rec.cut |-> eng_wb_rec.rec == '0)
  else $error("cut marker carries a record");

  // known outputs
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {eng_wb_valid, eng_out_valid, eng_trk_valid, fc_eng_ready, fetch_eng_ready}
  ))
  else $error("unknown engine handshake");

  assert property (@(posedge clk) disable iff (!rst_n) eng_wb_valid |-> !$isunknown(eng_wb_rec))
  else $error("unknown writeback record");

  assert property (@(posedge clk) disable iff (!rst_n) eng_out_valid |-> !$isunknown(
      eng_out_result
  ))
  else $error("unknown result");

  assert property (@(posedge clk) disable iff (!rst_n) eng_trk_valid |-> !$isunknown(
      eng_trk_sample
  ))
  else $error("unknown tracker sample");

  // rank-0 distance flag
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_out_valid && (eng_out_result.pad || eng_out_result.cut) |-> !eng_out_result.near_rank0)
  else $error("rank-0 distance flag set on padding or a cut marker");

  // k2 stays below 16, so a slot 0 match lies well inside five deviations
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_out_valid && !eng_out_result.pad && !eng_out_result.cut && eng_out_result.matched
      && (eng_out_result.match_rank == 2'd0) |-> eng_out_result.near_rank0)
  else $error("slot 0 match without the rank-0 distance flag");

  // credits
  assert property (@(posedge clk) disable iff (!rst_n)
      !wb_credit_next[WB_CREDIT_W] && (wb_credit_q <= WB_CREDIT_W'(WB_CREDITS)))
  else $error("writeback credit out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      !out_credit_next[OUT_CREDIT_W] && (out_credit_q <= OUT_CREDIT_W'(OUT_CREDITS)))
  else $error("output credit out of range");

  // the flags that the issue decision reads in place of the counters
  assert property (@(posedge clk) disable iff (!rst_n)
      (wb_credit_one_q == (wb_credit_q != '0)) && (out_credit_one_q == (out_credit_q != '0))
      && (out_credit_two_q == (out_credit_q >= OUT_CREDIT_W'(2))))
  else $error("credit flag differs from its counter");

  assert property (@(posedge clk) disable iff (!rst_n)
      (flight_empty_q[0] == (flight_q[0] == '0)) && (flight_empty_q[1] == (flight_q[1] == '0)))
  else $error("empty flag differs from the beats in flight");

  // input skids
  localparam int unsigned SKID_DEPTH = 2;

  egb_pix_t fc_skid_entry_prev_q;
  egb_fetch_rec_t fetch_skid_rec_prev_q;
  logic fetch_push_prev_q;

  always_ff @(posedge clk) begin
    fetch_push_prev_q <= fetch_eng_valid && fetch_eng_ready;
    fc_skid_entry_prev_q <= fc_skid_entry;
    fetch_skid_rec_prev_q <= fetch_skid_rec;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_skid_count <= 2'(SKID_DEPTH)) && (fetch_skid_count <= 2'(SKID_DEPTH)))
  else $error("input skid over its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_eng_ready == (fc_skid_count != 2'(SKID_DEPTH)))
      && (fetch_eng_ready == (fetch_skid_count != 2'(SKID_DEPTH))))
  else $error("input ready not taken from the skid count");

  // the map bit of the head follows the line map, the entry itself holds
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_skid_valid && !fc_skid_take |=> fc_skid_valid && (fc_skid_entry == fc_skid_entry_prev_q))
  else $error("pixel skid head changed before it was issued");

  // map bits of the pixel skid
  logic skid_head_map_change;

  assign skid_head_map_change = fc_eng_map_invalidate
      || (fc_eng_map_valid && (skid_map_line_q[skid_map_read_q] == fc_eng_map_line));

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_skid_valid |-> skid_map_line_q[skid_map_read_q] == fc_skid_entry.line)
  else $error("map bit of the pixel skid head kept for another line");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_skid_valid && fc_skid_take && !fc_skid_entry.cut |-> !skid_head_map_change)
  else $error("pixel issued in the clock that a map change of its line reaches the skid");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_skid_valid && !fetch_skid_take |=> fetch_skid_valid
      && (fetch_skid_rec == fetch_skid_rec_prev_q))
  else $error("record skid head changed before it was issued");

  // records taken up to the clock of eng_fetch_cut are dropped, one taken after it stays
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_cut_late_q |=> fetch_skid_count == 2'(fetch_push_prev_q))
  else $error("record of a cut frame left in the skid");

  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_skid_drop |-> !(fc_skid_valid && fc_skid_take && !fc_skid_entry.cut))
  else $error("pixel issued while the records of a cut frame are dropped");

  // the controller commits the next frame on this pulse
  assert property (@(posedge clk) disable iff (!rst_n) issue_sof |=> eng_fc_sof)
  else $error("start of frame issued without its pulse to the frame controller");

  assert property (@(posedge clk) disable iff (!rst_n) !issue_sof |=> !eng_fc_sof)
  else $error("start of frame pulse without an issue");

  // issue rules
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_skid_valid && fetch_skid_take && !fetch_skid_drop |-> fc_skid_valid && fc_skid_take
      && !fc_skid_entry.cut && !fc_skid_entry.x[0])
  else $error("record popped without its even pixel");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_skid_valid && fc_skid_take && fc_skid_entry.sof |-> trk_eng_ready)
  else $error("frame issued while the tracker is busy");

  // frame constants are written one cycle after the first pixel of their frame is issued
  assert property (@(posedge clk) disable iff (!rst_n)
      const_pending_q |-> !(valid_s0 && (beat_s0.pix.parity == const_parity_q)))
  else $error("beat reached stage 0 before the constants of its frame");

  // gain of each pixel, one on the lines that the previous frame initialized
  logic [GAIN_W-1:0] gain_expected;

  assign gain_expected = ((beat_s0.pix.line >= gain_q.fresh_line)
      && (beat_s0.pix.line < gain_q.init_line)) ? GAIN_ONE : gain_q.gain;

  assert property (@(posedge clk) disable iff (!rst_n)
      valid_s0 && !beat_s0.pix.cut |-> gain_s0 == gain_expected)
  else $error("pixel rescaled by a gain other than its line's");

  // the frame controller delivers pixels in pairs
  assert property (@(posedge clk) disable iff (!rst_n)
      fc_skid_valid && !fc_skid_entry.cut |-> (fc_skid_entry.x[0] == hold_valid_q))
  else $error("pixel out of pair order from the frame controller");

  assert property (@(posedge clk) disable iff (!rst_n)
      fc_eng_valid && !fc_eng_ready |=> fc_eng_valid && $stable(
      fc_eng_pix
  ))
  else $error("frame controller beat changed before it was taken");

endmodule
/* verilator lint_on SYNCASYNCNET */

bind egb_engine egb_engine_chk #(
    .WB_CREDITS (WB_CREDITS),
    .OUT_CREDITS(OUT_CREDITS),
    .FLIGHT_W   (FLIGHT_W)
) u_engine_chk (.*);

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_tracker_chk
  import egb_pkg::*;
  import egb_tracker_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                eng_trk_valid,
    // only the end flags of the sample are checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input egb_track_sample_t                   eng_trk_sample,
    /* verilator lint_on UNUSEDSIGNAL */
    input egb_gain_t                           trk_eng_gain,
    input logic                                trk_eng_ready,
    input logic              [     GAIN_W-1:0] trk_regs_gain,
    input logic                                track_en_q,
    input logic              [     GAIN_W-1:0] clamp_lo_q,
    input logic              [     GAIN_W-1:0] clamp_hi_q,
    input logic                                frame_cut_q,
    input logic              [    COORD_W-1:0] cut_line_q,
    input trk_bin_t          [   TRK_BINS-1:0] bin_q,
    input logic              [   TRK_BINS-1:0] bin_hit_s5,
    input logic                                add_s5,
    input logic              [TRK_COUNT_W-1:0] stable_total_q,
    input logic              [TRK_COUNT_W-1:0] max_count_q,
    input logic              [  TRK_BIN_W-1:0] fullest_q,
    input trk_state_e                          state_q
);

  localparam int unsigned READY_BOUND = 100;
  localparam logic [TRK_BIN_W-1:0] BIN_LAST = TRK_BIN_W'(TRK_BINS - 1);

  logic gain_in_clamps;

  assign gain_in_clamps = (trk_eng_gain.gain == GAIN_ONE) ||
      ((trk_eng_gain.gain <= clamp_hi_q) &&
       ((trk_eng_gain.gain >= clamp_lo_q) || (clamp_lo_q > clamp_hi_q)));

  // handshake
  a_no_sample_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !trk_eng_ready |-> !eng_trk_valid);

  a_ready_drops_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      trk_eng_ready
  ) |-> $past(
      eng_trk_valid && (eng_trk_sample.eof || eng_trk_sample.cut)
  ));

  a_ready_returns :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      trk_eng_ready
  ) |-> ##[1:READY_BOUND] trk_eng_ready);

  a_gain_stable_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) trk_eng_ready && $past(
      trk_eng_ready
  ) |-> $stable(
      trk_eng_gain
  ));

  a_regs_gain :
  assert property (@(posedge clk) disable iff (!rst_n) trk_regs_gain == trk_eng_gain.gain);

  // gain range, checked against the measured frame's registers
  a_gain_in_clamps :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(trk_eng_ready) |-> gain_in_clamps);

  a_gain_one_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && !track_en_q |-> trk_eng_gain.gain == GAIN_ONE);

  // init line, set only by a cut and never above the cut
  a_no_init_after_complete :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && !frame_cut_q |-> trk_eng_gain.init_line == TRK_LINE_NONE);

  a_init_from_cut :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && frame_cut_q |-> trk_eng_gain.init_line >= cut_line_q);

  // fresh line, the init line that the ended frame used
  a_fresh_from_init :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) |-> trk_eng_gain.fresh_line == $past(
      trk_eng_gain.init_line
  ));

  // histogram
  a_one_bin_per_sample :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bin_hit_s5));

  a_bin_needs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (bin_hit_s5 != '0) |-> add_s5);

  a_total_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) add_s5 |-> stable_total_q != '1);

  a_samples_only_collecting :
  assert property (@(posedge clk) disable iff (!rst_n) add_s5 |-> state_q == TRK_COLLECT);

  a_fullest_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fullest_q <= BIN_LAST);

  a_fullest_count :
  assert property (@(posedge clk) disable iff (!rst_n) bin_q[fullest_q].count == max_count_q);

  for (genvar bin_index = 0; bin_index < TRK_BINS; bin_index++) begin : g_bin
    a_count_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        bin_hit_s5[bin_index] |-> bin_q[bin_index].count != '1);

    a_count_within_max :
    assert property (@(posedge clk) disable iff (!rst_n) bin_q[bin_index].count <= max_count_q);

    a_count_within_total :
    assert property (@(posedge clk) disable iff (!rst_n) bin_q[bin_index].count <= stable_total_q);
  end

  // cover
  c_back_to_back_same_bin :
  cover property (@(posedge clk) disable iff (!rst_n) (bin_hit_s5 != '0) ##1 (bin_hit_s5 == $past(
      bin_hit_s5
  )));

  c_gain_applied :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && trk_eng_gain.gain != GAIN_ONE);

  c_init_at_cut :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && frame_cut_q && trk_eng_gain.init_line == cut_line_q);

  c_fresh_below_init :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && trk_eng_gain.fresh_line < trk_eng_gain.init_line);

  c_init_kept_below_cut :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      trk_eng_ready
  ) && frame_cut_q && trk_eng_gain.init_line > cut_line_q
      && trk_eng_gain.init_line != TRK_LINE_NONE);

endmodule

bind egb_tracker egb_tracker_chk u_tracker_chk (.*);

// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_hdr_chk
  import egb_pkg::*;
  import egb_hdr_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = egb_pkg::MAX_WIDTH,
    parameter int unsigned HDR_LINES = egb_pkg::HDR_LINES,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SLOT_W = $clog2(HDR_LINES)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_axis_video_tvalid,
    input logic                              s_axis_video_tready,
    input logic            [AXIS_DATA_W-1:0] s_axis_video_tdata,
    input logic                              s_axis_video_tuser,
    input logic                              s_axis_video_tlast,
    input logic                              s_axis_short_tvalid,
    input logic                              s_axis_short_tready,
    input logic            [AXIS_DATA_W-1:0] s_axis_short_tdata,
    input logic                              s_axis_short_tuser,
    input logic                              s_axis_short_tlast,
    input egb_hdr_cfg_t                      regs_hdr_cfg,
    input logic                              regs_hold,
    input logic                              hdr_fc_valid,
    input logic            [AXIS_DATA_W-1:0] hdr_fc_data,
    input logic                              hdr_fc_user,
    input logic                              hdr_fc_last,
    input logic                              hdr_fc_merged,
    input logic                              hdr_fc_sof_held,
    input egb_hdr_events_t                   hdr_regs_events,
    input egb_hdr_cfg_t                      cfg_q,
    input egb_hdr_cfg_t    [            1:0] cfg_copy_q,
    input logic                              ctrl_store_long_valid,
    input logic                              ctrl_store_long_claim,
    input egb_hdr_tag_t                      ctrl_store_long_tag,
    input logic                              ctrl_store_long_end,
    input logic                              ctrl_store_long_abort,
    input logic            [     SLOT_W-1:0] store_ctrl_next_slot,
    input logic                              ctrl_store_short_valid,
    input logic                              ctrl_store_short_first,
    input logic                              ctrl_store_short_allow,
    input logic            [     SLOT_W-1:0] ctrl_store_short_slot,
    input egb_hdr_tag_t                      ctrl_store_short_tag,
    input logic                              store_ctrl_valid,
    input logic                              store_ctrl_hit,
    input logic                              store_ctrl_unmerged,
    input logic                              ctrl_merge_valid,
    // only the flags of a pair are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input egb_hdr_pair_t                     ctrl_merge_pair,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                              merge_ctrl_valid,
    input logic                              drop_start,
    input logic                              short_end,
    input logic                              drop_owed_q,
    input logic                              pair_hold_valid,
    input logic                              pair_now,
    input logic                              pair_cut,
    input logic                              pair_second_valid,
    input logic                              pair_side_valid
);

  localparam int unsigned D = HDR_DELAY;
  localparam int unsigned STAGES = HDR_MERGE_STAGES;
  localparam int unsigned WAIT = HDR_STORE_DELAY;
  localparam int unsigned X_W = $clog2(MAX_WIDTH + 1);
  // a copy written this long after a merged short frame broke its minimum length is not checked
  localparam int unsigned BROKEN_CLOCKS = 3 * D;
  localparam int unsigned BROKEN_W = $clog2(BROKEN_CLOCKS + 1);
  localparam int unsigned MIN_SHORT = D + 2;
  localparam int unsigned AGE_W = $clog2(MIN_SHORT + 1);

  typedef enum logic [1:0] {
    MODE_PASS,
    MODE_STORE,
    MODE_DROP
  } mode_e;

  typedef struct packed {
    logic                   valid;
    logic                   user;
    logic                   last;
    logic                   merged;
    logic [AXIS_DATA_W-1:0] data;
  } beat_t;

  // frame modes, from the ports
  logic long_take;
  logic long_sof;
  logic short_take;
  logic short_sof;
  logic enable_q;
  logic enable_commit;
  mode_e mode_q;
  mode_e mode_start;
  mode_e long_mode;
  logic short_merge_q;
  logic short_merged;
  logic short_ended;
  logic long_beat;
  logic short_beat;
  beat_t beat;
  logic flush;

  // expected output schedule
  beat_t pend_q;
  beat_t pend_d;
  beat_t due_now;
  beat_t due_next;
  beat_t [D:0] due_q;
  logic frame_seen_q;
  logic frame_merged_q;

  // start of frame held, the schedule's pending beat seen at the pair register
  localparam int unsigned HELD_LAG = 1 + WAIT;
  logic [15:0] sent_count_q;
  logic [15:0] out_count_q;
  logic [HELD_LAG-1:0] held_pend_q;
  logic [HELD_LAG-1:0][15:0] held_ahead_q;
  logic held_expected;

  // long line lengths
  logic store_beat;
  logic [X_W-1:0] line_x_q;
  logic [X_W-1:0] line_x;
  logic [X_W-1:0] width_q;
  logic width_known_q;
  logic width_known;
  logic length_error_q;
  logic length_error_seen;
  logic length_error;
  logic [1:0] length_error_due_q;

  // short frame drops
  logic [1:0] drops_new;
  logic [1:0] drops_new_q;
  logic [1:0] drops_owed_q;
  logic [2:0] drops_owed_next;
  logic off_drop_due_q;

  // slots as the store's port traffic leaves them
  egb_hdr_tag_t [HDR_LINES-1:0] slot_tag_q;
  logic [HDR_LINES-1:0][X_W-1:0] slot_length_q;
  logic [HDR_LINES-1:0] slot_used_q;
  logic [HDR_LINES-1:0] slot_ended_q;
  logic [HDR_LINES-1:0] slot_matched_q;
  logic [SLOT_W-1:0] write_slot_q;
  logic line_match;
  logic line_match_q;
  logic [SLOT_W-1:0] line_slot;
  logic [SLOT_W-1:0] line_slot_q;
  logic [X_W-1:0] short_x;
  logic [X_W-1:0] short_x_q;
  logic line_claimed;
  logic hit_expected;
  logic [WAIT-1:0] hit_due_q;
  logic [WAIT-1:0] short_due_q;
  logic [WAIT-1:0] first_due_q;
  logic unmerged_expected;
  logic unmerged_due_q;
  logic line_missed_q;
  logic miss_due_q;
  logic unmerged_event_due_q;

  // datapath occupancy and settings copies
  logic [STAGES-1:0] flight_valid_q;
  logic [STAGES-1:0] flight_merged_q;
  logic [STAGES-1:0] flight_sel_q;
  logic [1:0] copy_inside;
  egb_hdr_cfg_t [1:0] copy_prev_q;
  egb_hdr_cfg_t cfg_prev_q;
  egb_hdr_cfg_t regs_prev_q;
  logic commit_prev_q;
  logic cfg_written_q;
  logic copy_write_prev_q;
  logic copy_sel_q;
  logic [1:0] copy_written_q;
  logic [AGE_W-1:0] short_age_q;
  logic [BROKEN_W-1:0] broken_q;
  logic [1:0] assembler_hits_q;

  // frame modes
  assign long_take = s_axis_video_tvalid && s_axis_video_tready;
  assign long_sof = long_take && s_axis_video_tuser;
  assign short_take = s_axis_short_tvalid && s_axis_short_tready;
  assign short_sof = short_take && s_axis_short_tuser;
  assign enable_commit = regs_hold ? enable_q : regs_hdr_cfg.enable;

  always_comb begin
    mode_start = MODE_PASS;
    if (enable_commit) begin
      mode_start = MODE_STORE;
    end else if (enable_q) begin
      mode_start = MODE_DROP;
    end
  end

  assign long_mode = long_sof ? mode_start : mode_q;
  assign short_ended = long_sof && (mode_start == MODE_PASS) && short_merge_q;
  assign short_merged = short_sof ? (long_mode == MODE_STORE) : short_merge_q && !short_ended;
  assign long_beat = long_take && (long_mode == MODE_PASS);
  assign short_beat = short_take && short_merged;

  always_comb begin
    beat = '0;
    if (long_beat) begin
      beat = '{1'b1, s_axis_video_tuser, s_axis_video_tlast, 1'b0, s_axis_video_tdata};
    end else if (short_beat) begin
      beat = '{1'b1, s_axis_short_tuser, s_axis_short_tlast, 1'b1, s_axis_short_tdata};
    end
  end

  assign flush = (long_sof && (mode_q == MODE_PASS)) || (short_sof && short_merge_q) ||
      (beat.valid && beat.user);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      mode_q <= MODE_PASS;
      short_merge_q <= 1'b0;
    end else begin
      if (long_sof) begin
        enable_q <= enable_commit;
        mode_q   <= mode_start;
      end
      short_merge_q <= short_merged;
    end
  end

  assert property (@(posedge clk) s_axis_video_tready == rst_n && s_axis_short_tready == rst_n)
  else $error("tready differs from the reset");

  assert property (@(posedge clk) disable iff (!rst_n) !(long_beat && short_beat))
  else $error("both streams selected in one clock");

  // expected output schedule, from the table of pair timing
  always_comb begin
    due_now  = '0;
    due_next = '0;
    pend_d   = pend_q;
    if (flush && pend_q.valid) begin
      due_now = pend_q;
      pend_d.valid = 1'b0;
    end
    if (beat.valid) begin
      if (pend_d.valid) begin
        due_now = pend_d;
        due_next = beat;
        pend_d.valid = 1'b0;
      end else if (beat.last) begin
        due_next = beat;
      end else begin
        pend_d = beat;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= '0;
      due_q  <= '0;
    end else begin
      pend_q <= pend_d;
      for (int index = 0; index < D - 1; index++) begin
        due_q[index] <= due_q[index+1];
      end
      due_q[D-1] <= due_now.valid ? due_now : due_q[D];
      due_q[D]   <= due_next;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(due_now.valid && due_q[D].valid))
  else $error("two pixels due in one clock");

  assert property (@(posedge clk) disable iff (!rst_n) hdr_fc_valid == due_q[0].valid)
  else $error("output beat missing, extra or out of time");

  assert property (@(posedge clk) disable iff (!rst_n)
      !hdr_fc_valid || (hdr_fc_user == due_q[0].user && hdr_fc_last == due_q[0].last &&
      hdr_fc_merged == due_q[0].merged))
  else $error("output tuser, tlast or mark differs from the input beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      !hdr_fc_valid || due_q[0].merged || hdr_fc_data == due_q[0].data)
  else $error("passed-through beat changed");

  assert property (@(posedge clk) disable iff (!rst_n)
      !hdr_fc_valid || !due_q[0].merged || hdr_fc_data[AXIS_DATA_W-1:2*PIX_W] == '0)
  else $error("merged beat with upper bits set");

  // the mark holds over a frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_seen_q   <= 1'b0;
      frame_merged_q <= 1'b0;
    end else if (hdr_fc_valid) begin
      frame_seen_q   <= 1'b1;
      frame_merged_q <= hdr_fc_merged;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !(hdr_fc_valid && !hdr_fc_user && frame_seen_q) || hdr_fc_merged == frame_merged_q)
  else $error("mark changed inside a frame");

  // internal slots of the pair assembly and the output
  assert property (@(posedge clk) disable iff (!rst_n) !(pair_hold_valid && (pair_now || pair_cut)))
  else $error("held lone pixel meets another entry");

  assert property (@(posedge clk) disable iff (!rst_n) !(pair_side_valid && pair_second_valid))
  else $error("second pixel meets a first pixel at the output");

  // start of frame held
  // The pending beat reaches the pair register HELD_LAG clocks after the schedule holds it.
  // Every beat scheduled before it is ahead of it, and it is held once all of those left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_count_q <= '0;
      out_count_q  <= '0;
      held_pend_q  <= '0;
      held_ahead_q <= '0;
    end else begin
      sent_count_q <= sent_count_q + 16'(due_now.valid) + 16'(due_next.valid);
      out_count_q  <= out_count_q + 16'(hdr_fc_valid);
      held_pend_q  <= {held_pend_q[HELD_LAG-2:0], pend_q.valid && pend_q.user};
      held_ahead_q <= {held_ahead_q[HELD_LAG-2:0], sent_count_q};
    end
  end

  assign held_expected = held_pend_q[HELD_LAG-1] && (out_count_q == held_ahead_q[HELD_LAG-1]);

  assert property (@(posedge clk) disable iff (!rst_n) hdr_fc_sof_held == held_expected)
  else $error("start of frame held flag differs from the pending beat and the beats ahead");

  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_fc_sof_held |-> !hdr_fc_valid && !ctrl_merge_valid && !merge_ctrl_valid &&
      !pair_hold_valid && !pair_side_valid && !pair_second_valid)
  else $error("start of frame held with a beat still in the merge");

  // line lengths of stored long frames
  assign store_beat = long_take && (long_mode == MODE_STORE);
  assign line_x = s_axis_video_tuser ? '0 : line_x_q;
  assign width_known = !s_axis_video_tuser && width_known_q;
  assign length_error_seen = !s_axis_video_tuser && length_error_q;

  always_comb begin
    length_error = 1'b0;
    if (store_beat && !length_error_seen) begin
      if (width_known) begin
        length_error = (line_x == width_q) || (s_axis_video_tlast && (line_x < width_q - 1'b1));
      end else begin
        length_error = (line_x == X_W'(MAX_WIDTH));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_x_q <= '0;
      width_q <= '0;
      width_known_q <= 1'b0;
      length_error_q <= 1'b0;
      length_error_due_q <= '0;
    end else begin
      if (store_beat && !length_error_seen) begin
        line_x_q <= s_axis_video_tlast ? '0 : line_x + 1'b1;
        length_error_q <= length_error;
        if (!width_known && s_axis_video_tlast) begin
          width_q <= line_x + 1'b1;
        end
        width_known_q <= width_known || s_axis_video_tlast;
      end
      length_error_due_q <= {length_error_due_q[0], length_error};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_regs_events.long_error == length_error_due_q[1])
  else $error("HDR_LONG_ERROR not raised exactly once for its line");

  // starts and drops
  assert property (@(posedge clk) disable iff (!rst_n) hdr_regs_events.start == long_sof)
  else $error("HDR_START not in the clock of the long start of frame");

  assign drops_new = 2'(short_sof && (long_mode != MODE_STORE)) + 2'(short_ended);
  assign drops_owed_next = 3'(drops_owed_q) + 3'(drops_new_q) - 3'(hdr_regs_events.short_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_drop_due_q <= 1'b0;
      drops_new_q <= '0;
      drops_owed_q <= '0;
    end else begin
      off_drop_due_q <= long_sof && (mode_start == MODE_DROP);
      drops_new_q <= drops_new;
      drops_owed_q <= drops_owed_next[1:0];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) hdr_regs_events.off_drop == off_drop_due_q)
  else $error("HDR_OFF_DROP not raised exactly once for a dropped long frame");

  // each drop is counted a clock after its cause, or one clock later when two meet
  assert property (@(posedge clk) disable iff (!rst_n)
      !hdr_regs_events.short_drop || (drops_owed_q != '0) || (drops_new_q != '0))
  else $error("HDR_SHORT_DROP without a dropped or ended short frame");

  assert property (@(posedge clk) disable iff (!rst_n)
      drops_owed_next <= 3'd1 && (drops_owed_q == '0 || hdr_regs_events.short_drop))
  else $error("HDR_SHORT_DROP late or lost");

  assert property (@(posedge clk) disable iff (!rst_n) !(drop_start && short_end && drop_owed_q))
  else $error("more than one short drop owed");

  // slots, as the claims, ends and lookups at the store's ports leave them
  always_comb begin
    line_slot = line_slot_q;
    line_match = line_match_q;
    short_x = short_x_q;
    if (ctrl_store_short_first) begin
      line_slot = ctrl_store_short_slot;
      line_match = ctrl_store_short_allow && slot_used_q[line_slot] && slot_ended_q[line_slot] &&
          (slot_tag_q[line_slot] == ctrl_store_short_tag);
      short_x = '0;
    end
  end

  assign line_claimed = ctrl_store_long_claim && (store_ctrl_next_slot == line_slot);
  assign hit_expected = ctrl_store_short_valid && line_match && !line_claimed &&
      (short_x < slot_length_q[line_slot]);
  assign unmerged_expected = ctrl_store_long_claim && slot_used_q[store_ctrl_next_slot] &&
      !slot_matched_q[store_ctrl_next_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q <= '0;
      slot_ended_q <= '0;
      slot_matched_q <= '0;
      write_slot_q <= '0;
      line_match_q <= 1'b0;
      line_slot_q <= '0;
      short_x_q <= '0;
      hit_due_q <= '0;
      short_due_q <= '0;
      first_due_q <= '0;
      unmerged_due_q <= 1'b0;
    end else begin
      if (ctrl_store_short_first && line_match) begin
        slot_matched_q[line_slot] <= 1'b1;
      end
      if (ctrl_store_long_claim) begin
        write_slot_q <= store_ctrl_next_slot;
        slot_used_q[store_ctrl_next_slot] <= 1'b1;
        slot_ended_q[store_ctrl_next_slot] <= ctrl_store_long_end;
        slot_matched_q[store_ctrl_next_slot] <= 1'b0;
        slot_tag_q[store_ctrl_next_slot] <= ctrl_store_long_tag;
        slot_length_q[store_ctrl_next_slot] <= X_W'(1);
      end else if (ctrl_store_long_valid) begin
        slot_length_q[write_slot_q] <= slot_length_q[write_slot_q] + 1'b1;
        if (ctrl_store_long_end) begin
          slot_ended_q[write_slot_q] <= 1'b1;
        end
      end
      if (ctrl_store_short_valid) begin
        line_slot_q <= line_slot;
        if (short_x != X_W'(MAX_WIDTH)) begin
          short_x_q <= short_x + 1'b1;
        end
      end
      line_match_q <= line_match && !line_claimed;
      hit_due_q <= {hit_due_q[WAIT-2:0], hit_expected};
      short_due_q <= {short_due_q[WAIT-2:0], ctrl_store_short_valid};
      first_due_q <= {first_due_q[WAIT-2:0], ctrl_store_short_first};
      unmerged_due_q <= unmerged_expected;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_store_long_abort || !ctrl_store_long_claim)
  else $error("abort given with a claim");

  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_valid == short_due_q[WAIT-1])
  else $error("store answer out of time");

  // a long pixel only from the slot whose tag the short line's lookup matched
  assert property (@(posedge clk) disable iff (!rst_n)
      !store_ctrl_valid || store_ctrl_hit == hit_due_q[WAIT-1])
  else $error("store hit differs from the slot's line, end, length or later claims");

  assert property (@(posedge clk) disable iff (!rst_n) store_ctrl_unmerged == unmerged_due_q)
  else $error("unmerged slot not reported exactly once");

  // every long pixel of a pair came from a store hit, and at most a pair's worth is held between
  // the store and the datapath
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembler_hits_q <= '0;
    end else begin
      assembler_hits_q <= assembler_hits_q + 2'(store_ctrl_valid && store_ctrl_hit) -
          (ctrl_merge_valid ? 2'(ctrl_merge_pair.has_long[0]) +
          2'(!ctrl_merge_pair.lone && ctrl_merge_pair.has_long[1]) : 2'd0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) assembler_hits_q <= 2'd2)
  else $error("long pixels entered the datapath without a store hit");

  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_merge_valid || !ctrl_merge_pair.pass || ctrl_merge_pair.has_long == '0)
  else $error("passed-through pair with a long pixel");

  // a merged pair reads the copy written at its short frame's start, which must have been written
  assert property (@(posedge clk) disable iff (!rst_n)
      !ctrl_merge_valid || ctrl_merge_pair.pass || copy_written_q[ctrl_merge_pair.cfg_sel])
  else $error("merged pair selects a settings copy never written");

  // misses and unmerged slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_missed_q <= 1'b0;
      miss_due_q <= 1'b0;
      unmerged_event_due_q <= 1'b0;
    end else begin
      if (store_ctrl_valid) begin
        line_missed_q <= (line_missed_q && !first_due_q[WAIT-1]) || !store_ctrl_hit;
      end
      miss_due_q <= store_ctrl_valid && !store_ctrl_hit && !(line_missed_q && !first_due_q[WAIT-1]);
      unmerged_event_due_q <= store_ctrl_unmerged;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) hdr_regs_events.miss == miss_due_q)
  else $error("HDR_MISS not raised exactly once for a short line with a miss");

  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_regs_events.unmerged == unmerged_event_due_q)
  else $error("HDR_UNMERGED not passed on");

  // datapath occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
      flight_merged_q <= '0;
      flight_sel_q <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[STAGES-2:0], ctrl_merge_valid};
      flight_merged_q <= {flight_merged_q[STAGES-2:0], !ctrl_merge_pair.pass};
      flight_sel_q <= {flight_sel_q[STAGES-2:0], ctrl_merge_pair.cfg_sel};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) merge_ctrl_valid == flight_valid_q[STAGES-1])
  else $error("datapath answer out of time");

  assert property (@(posedge clk) disable iff (!rst_n) pair_side_valid == merge_ctrl_valid)
  else $error("side pipeline out of step with the datapath");

  // pairs that entered before this clock and are read by the datapath in it
  always_comb begin
    copy_inside = '0;
    for (int stage = 0; stage < STAGES - 1; stage++) begin
      if (flight_valid_q[stage] && flight_merged_q[stage]) begin
        copy_inside[flight_sel_q[stage]] = 1'b1;
      end
    end
  end

  // Settings are not reset, so each is compared only from its first write on.
  // settings, the active copy and the two copies of short frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_prev_q <= 1'b0;
      cfg_written_q <= 1'b0;
      copy_write_prev_q <= 1'b0;
      copy_sel_q <= 1'b0;
      copy_written_q <= '0;
      short_age_q <= '0;
      broken_q <= '0;
    end else begin
      commit_prev_q <= long_sof && !regs_hold;
      cfg_written_q <= cfg_written_q || commit_prev_q;
      copy_write_prev_q <= short_sof && (long_mode == MODE_STORE);
      // the copies alternate, the first merged short frame taking copy 1
      if (short_sof && (long_mode == MODE_STORE)) begin
        copy_sel_q <= !copy_sel_q;
        copy_written_q[!copy_sel_q] <= 1'b1;
      end
      if (short_sof) begin
        short_age_q <= '0;
      end else if (short_age_q != AGE_W'(MIN_SHORT)) begin
        short_age_q <= short_age_q + 1'b1;
      end
      if (short_sof && short_merge_q && (short_age_q < AGE_W'(MIN_SHORT - 1))) begin
        broken_q <= BROKEN_W'(BROKEN_CLOCKS);
      end else if (broken_q != '0) begin
        broken_q <= broken_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    cfg_prev_q  <= cfg_q;
    regs_prev_q <= regs_hdr_cfg;
    copy_prev_q <= cfg_copy_q;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_prev_q ? cfg_q == regs_prev_q : !cfg_written_q || cfg_q == cfg_prev_q)
  else $error("merge settings changed other than by a commit that was not held");

  // a merged short frame's copy holds its long frame's settings, a same-clock commit included
  assert property (@(posedge clk) disable iff (!rst_n)
      !copy_write_prev_q || cfg_copy_q[copy_sel_q] == cfg_q)
  else $error("settings copy differs from the long frame's settings");

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    assert property (@(posedge clk) disable iff (!rst_n)
        !copy_written_q[copy] || cfg_copy_q[copy] == copy_prev_q[copy] || copy_write_prev_q)
    else $error("settings copy changed other than at a merged short start of frame");

    assert property (@(posedge clk) disable iff (!rst_n)
        !copy_written_q[copy] || cfg_copy_q[copy] == copy_prev_q[copy] || !copy_inside[copy] ||
        broken_q != '0)
    else $error("settings copy changed under a pair inside the datapath");
  end

endmodule
/* verilator lint_on SYNCASYNCNET */

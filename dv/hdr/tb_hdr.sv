`timescale 1ns / 1ps

module tb_hdr;

  import egb_pkg::*;
  import egb_hdr_pkg::*;

  localparam int Width = 64;
  localparam int Lines = 4;
  localparam int Delay = HDR_DELAY;
  localparam int EventWindow = HDR_DELAY + 2;
  localparam int DrainCycles = 200;
  // a beat waits in the pair register from this many clocks after its transfer
  localparam int HeldLag = HDR_DELAY - HDR_MERGE_STAGES - 1;

  localparam int EvMiss = 0;
  localparam int EvLongError = 1;
  localparam int EvUnmerged = 2;
  localparam int EvShortDrop = 3;
  localparam int EvOffDrop = 4;
  localparam int Events = 5;

  typedef struct packed {
    logic                   valid;
    logic                   user;
    logic                   last;
    logic [AXIS_DATA_W-1:0] data;
  } beat_t;

  typedef struct {
    bit                     user;
    bit                     last;
    bit                     merged;
    logic [AXIS_DATA_W-1:0] data;
  } pixel_t;

  // clocks in which a start of frame waits in the pair register, and its last beat ahead
  typedef struct {
    bit merged;
    bit open;
    int first_cycle;
    int last_cycle;
    int ahead;
  } held_t;

  typedef enum {
    MODE_PASS,
    MODE_STORE,
    MODE_DROP
  } mode_e;

  // dut
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic s_axis_video_tvalid = 1'b0;
  logic s_axis_video_tready;
  logic [AXIS_DATA_W-1:0] s_axis_video_tdata = '0;
  logic s_axis_video_tuser = 1'b0;
  logic s_axis_video_tlast = 1'b0;
  logic s_axis_short_tvalid = 1'b0;
  logic s_axis_short_tready;
  logic [AXIS_DATA_W-1:0] s_axis_short_tdata = '0;
  logic s_axis_short_tuser = 1'b0;
  logic s_axis_short_tlast = 1'b0;
  egb_hdr_cfg_t regs_hdr_cfg;
  logic regs_hold = 1'b0;
  logic hdr_fc_valid;
  logic [AXIS_DATA_W-1:0] hdr_fc_data;
  logic hdr_fc_user;
  logic hdr_fc_last;
  logic hdr_fc_merged;
  logic hdr_fc_sof_held;
  egb_hdr_events_t hdr_regs_events;

  egb_hdr #(
      .MAX_WIDTH(Width),
      .HDR_LINES(Lines)
  ) dut (
      .*
  );

  always #1 clk = !clk;

  int failures = 0;
  int cycle = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  // stimulus, one entry per clock
  beat_t long_plan[$];
  beat_t short_plan[$];
  bit enable_plan[$];
  bit hold_plan[$];
  bit reset_plan[$];
  logic [PIX_W-1:0] knee_plan[$];

  // run settings
  string profile;
  int frames;
  int gap_pct;
  int enable_pct;
  int hold_pct;
  int error_pct;
  int cut_pct;
  int tiny_pct;
  int stagger_lines;
  int fixed_width;
  int frame_blank;
  int held_pct;
  bit early_sof;
  bit independent;
  bit with_reset;

  function automatic logic [AXIS_DATA_W-1:0] random_data();
    return AXIS_DATA_W'($urandom);
  endfunction

  function automatic void add_idle(ref beat_t plan[$], input int clocks);
    repeat (clocks) plan.push_back('0);
  endfunction

  // one frame: its line widths, and the beats after which a start of frame cuts it (or -1)
  function automatic void add_frame(ref beat_t plan[$], input int widths[$], input int cut,
                                    input int line_blank);
    int beats = 0;
    foreach (widths[line]) begin
      for (int x = 0; x < widths[line]; x++) begin
        if (beats == cut) return;
        if (beats == 1 && held_pct != 0 && $urandom_range(99) < held_pct)
          add_idle(plan, $urandom_range(Delay, Delay + 20));
        while ($urandom_range(99) < gap_pct) plan.push_back('0);
        plan.push_back('{1'b1, beats == 0, x == widths[line] - 1, random_data()});
        beats++;
      end
      add_idle(plan, line_blank);
    end
  endfunction

  // line widths of one frame, with the length errors and cuts of the profile
  function automatic void frame_shape(output int widths[$], output int cut);
    int width;
    int height;
    widths = {};
    cut = -1;
    if ($urandom_range(99) < tiny_pct) begin
      width  = $urandom_range(1, 3);
      height = $urandom_range(1, 2);
    end else begin
      width  = $urandom_range(99) < 50 ? $urandom_range(4, 16) : $urandom_range(17, Width);
      height = $urandom_range(2, 9);
    end
    for (int line = 0; line < height; line++) widths.push_back(width);
    if ($urandom_range(99) < error_pct) begin
      int line = $urandom_range(0, height - 1);
      unique case ($urandom_range(
          2
      ))
        0: widths[line] = $urandom_range(1, width);
        1: widths[line] = width + $urandom_range(1, 4);
        default: widths[0] = Width + $urandom_range(1, 6);
      endcase
    end
    if ($urandom_range(99) < cut_pct) begin
      int total = 0;
      foreach (widths[line]) total += widths[line];
      cut = $urandom_range(1, total);
    end
  endfunction

  // clocks from each line's first beat to its last, and from its first beat to that of the line
  // that claims its slot again
  function automatic void line_spans(output int longest, output int reuse);
    int first[$];
    int last [$];
    foreach (long_plan[index]) begin
      if (long_plan[index].valid && (first.size() == last.size())) first.push_back(index);
      if (long_plan[index].valid && long_plan[index].last) last.push_back(index);
    end
    longest = 0;
    reuse   = long_plan.size();
    foreach (last[line]) begin
      if (last[line] - first[line] > longest) longest = last[line] - first[line];
      if (line + Lines < first.size() && first[line+Lines] - first[line] < reuse)
        reuse = first[line+Lines] - first[line];
    end
  endfunction

  function automatic void add_short_frames();
    int widths[$];
    int cut;
    while (short_plan.size() < long_plan.size()) begin
      frame_shape(widths, cut);
      add_frame(short_plan, widths, cut, $urandom_range(0, 12));
      add_idle(short_plan, $urandom_range(0, 60));
    end
  endfunction

  // a short frame written over the plan from its first beat on, at least the given clocks long
  function automatic void add_short_at(int at, int clocks);
    beat_t frame[$];
    int widths[$];
    int cut;
    if (clocks == 0) begin
      frame_shape(widths, cut);
    end else begin
      cut = -1;
      repeat (clocks / (Width + 2) + 3) widths.push_back(Width);
    end
    add_frame(frame, widths, cut, 2);
    while (frame.size() != 0 && !frame[0].valid) void'(frame.pop_front());
    foreach (frame[index]) begin
      if (at + index < short_plan.size()) short_plan[at+index] = frame[index];
    end
  endfunction

  function automatic void build_plans();
    int widths[$];
    int cut;
    int sof_at[$];
    bit frame_enable[$];
    int frame_setup[$];
    int ended_at_frame[2];
    int line_blank = $urandom_range(2, 12);
    int shift;
    int longest;
    int reuse;
    bit enable = 1'b1;
    logic [PIX_W-1:0] knee = '0;

    // a few long beats ahead of the first start of frame pass through
    add_idle(long_plan, $urandom_range(4, 8));
    for (int beat = 0; beat < 5; beat++) begin
      long_plan.push_back('{1'b1, 1'b0, beat == 4, random_data()});
    end
    add_idle(long_plan, 3);
    for (int frame = 0; frame < frames; frame++) begin
      frame_shape(widths, cut);
      if (fixed_width != 0) foreach (widths[line]) widths[line] = fixed_width;
      sof_at.push_back(long_plan.size());
      add_frame(long_plan, widths, cut, line_blank);
      while (!long_plan[sof_at[frame]].valid) sof_at[frame]++;
      add_idle(long_plan, $urandom_range(frame_blank, frame_blank + 35));
    end

    // each frame's enable, set up a few clocks ahead of its start
    for (int frame = 0; frame < frames; frame++) begin
      frame_enable.push_back($urandom_range(99) < enable_pct);
      frame_setup.push_back(sof_at[frame] - $urandom_range(0, 3));
    end

    // Merged short frames still open when a passed-through long frame starts, the second with
    // a short frame that starts in that clock.
    if (independent) begin
      ended_at_frame[0] = $urandom_range(1, frames / 2 - 4);
      ended_at_frame[1] = $urandom_range(frames / 2, frames - 4);
      foreach (ended_at_frame[scenario]) begin
        int frame = ended_at_frame[scenario];
        frame_enable[frame]   = 1'b1;
        frame_enable[frame+1] = 1'b0;
        frame_enable[frame+2] = 1'b0;
      end
    end

    for (int index = 0, frame = 0; index < long_plan.size(); index++) begin
      if (frame < frames && index == frame_setup[frame]) begin
        enable = frame_enable[frame];
        knee   = PIX_W'($urandom);
        frame++;
      end
      enable_plan.push_back(enable);
      knee_plan.push_back(knee);
      hold_plan.push_back($urandom_range(99) < hold_pct);
    end
    // the commits of the frames that end a merged short frame are not held
    foreach (ended_at_frame[scenario]) begin
      if (independent) begin
        for (int frame = 0; frame < 3; frame++)
        hold_plan[sof_at[ended_at_frame[scenario]+frame]] = 1'b0;
      end
    end

    if (independent) begin
      // stray beats ahead of the first short start of frame are dropped silently
      add_idle(short_plan, 6);
      short_plan.push_back('{1'b1, 1'b0, 1'b0, random_data()});
      short_plan.push_back('{1'b1, 1'b0, 1'b1, random_data()});
      add_idle(short_plan, $urandom_range(0, 50));
      add_short_frames();
      // Short frames that start in the clock of a long start of frame, written in order so that
      // each keeps its start, and away from the frames that a long frame ends.
      for (int frame = 1; frame < frames; frame += $urandom_range(4, 12)) begin
        bit near = 1'b0;
        foreach (ended_at_frame[scenario]) begin
          if (frame >= ended_at_frame[scenario] - 1 && frame <= ended_at_frame[scenario] + 4)
            near = 1'b1;
        end
        if (!near) add_short_at(sof_at[frame], 0);
      end
      foreach (ended_at_frame[scenario]) begin
        int frame = ended_at_frame[scenario];
        add_short_at(sof_at[frame] + 1, sof_at[frame+2] - sof_at[frame]);
        if (scenario == 1) add_short_at(sof_at[frame+2], 0);
      end
    end else begin
      // the short exposure of each line a fixed number of clocks after the long one
      line_spans(longest, reuse);
      if (fixed_width != 0) begin
        // inside the window in which every short line finds its long line whole
        shift = longest + 1 + (stagger_lines - 1) * (reuse / Lines);
        if (shift + longest >= reuse) shift = longest + 1;
        if (shift + longest >= reuse)
          $fatal(1, "no stagger fits the ring: line %0d, reuse %0d", longest, reuse);
      end else begin
        shift = stagger_lines * (Width / 2 + line_blank) + $urandom_range(0, 8);
      end
      add_idle(short_plan, shift);
      foreach (long_plan[index]) begin
        beat_t beat = long_plan[index];
        if (beat.valid) beat.data = random_data();
        short_plan.push_back(beat);
      end
      // the first short beat of each frame moved into the clock of the long start of frame
      if (early_sof) begin
        for (int index = 0; index < sof_at[0] + shift; index++) short_plan[index] = '0;
        foreach (sof_at[frame]) begin
          short_plan[sof_at[frame]] = short_plan[sof_at[frame]+shift];
          short_plan[sof_at[frame]+shift] = '0;
        end
      end
    end

    while (short_plan.size() < long_plan.size()) short_plan.push_back('0);
    while (long_plan.size() < short_plan.size()) long_plan.push_back('0);
    while (enable_plan.size() < long_plan.size()) begin
      enable_plan.push_back(enable);
      knee_plan.push_back(knee);
      hold_plan.push_back(1'b0);
    end

    // reset: held low at the start, and once in mid-traffic if asked
    foreach (long_plan[index]) reset_plan.push_back(index < 3);
    if (with_reset) begin
      int at = $urandom_range(long_plan.size() / 3, 2 * long_plan.size() / 3);
      for (int index = at; index < at + $urandom_range(1, 4); index++) reset_plan[index] = 1'b1;
    end
  endfunction

  // reference model of the specification, at the ports
  mode_e long_mode;
  bit enable_last;
  bit short_merged;
  bit short_seen;
  bit long_pend;
  pixel_t long_pend_pixel;
  bit short_pend;
  pixel_t short_pend_pixel;
  pixel_t expected[int];
  int event_due[Events][$];
  held_t held_windows[$];

  // long frames that were stored, by number
  int frame_first_slot[int];
  int frame_error_line[int];
  int long_frame;
  int next_frame;
  int long_x;
  int long_y;
  int long_width;
  bit long_error;
  int long_slot;

  // slots
  int slot_frame[Lines];
  int slot_line[Lines];
  int slot_length[Lines];
  int slot_end[Lines];
  bit slot_used[Lines];
  bit slot_matched[Lines];
  int next_slot;

  // short lines
  int short_frame;
  int short_x;
  int short_y;
  int short_slot;
  bit short_match;
  bit short_line_first;
  bit short_line_missed;

  // counts
  int count_in[2];
  int count_out[2];
  int count_events[Events];
  int count_pairs;
  int count_lone_last;
  int count_lone_cut;
  int count_ended;
  int count_hits;
  int count_matched_lines;
  int count_same_clock;
  int count_double_drop;
  int count_resets;
  int count_held[2];

  function automatic void model_reset();
    long_mode = MODE_PASS;
    enable_last = 1'b0;
    short_merged = 1'b0;
    short_seen = 1'b0;
    long_pend = 1'b0;
    short_pend = 1'b0;
    expected.delete();
    for (int index = 0; index < Events; index++) event_due[index].delete();
    held_windows.delete();
    long_frame = -1;
    long_error = 1'b0;
    next_slot = 0;
    short_line_first = 1'b1;
    short_match = 1'b0;
    for (int slot = 0; slot < Lines; slot++) begin
      slot_used[slot] = 1'b0;
      slot_matched[slot] = 1'b0;
    end
  endfunction

  function automatic void expect_pixel(int at, pixel_t pixel);
    if (expected.exists(at)) fail($sformatf("two pixels due at cycle %0d", at));
    expected[at] = pixel;
  endfunction

  function automatic void expect_event(int kind);
    event_due[kind].push_back(cycle);
  endfunction

  // a start of frame is held from its arrival in the pair register until it leaves, once
  // every pixel due before it has been sent
  function automatic void held_open(pixel_t pixel);
    int last_due;
    if (!pixel.user) return;
    if (!expected.last(last_due)) last_due = -1;
    held_windows.push_back('{pixel.merged, 1'b1, cycle + HeldLag, 0, last_due});
  endfunction

  function automatic void held_close(pixel_t pixel);
    if (!pixel.user) return;
    foreach (held_windows[index]) begin
      if (held_windows[index].open && held_windows[index].merged == pixel.merged) begin
        held_windows[index].open  = 1'b0;
        held_windows[index].last_cycle = cycle + HeldLag - 1;
      end
    end
  endfunction

  // a beat of the selected stream, paired as the table of pair timing gives
  function automatic void take_pixel(ref bit pend, ref pixel_t pend_pixel, input pixel_t pixel);
    if (pend) begin
      expect_pixel(cycle + Delay, pend_pixel);
      expect_pixel(cycle + Delay + 1, pixel);
      held_close(pend_pixel);
      pend = 1'b0;
      count_pairs++;
    end else if (pixel.last) begin
      expect_pixel(cycle + Delay + 1, pixel);
      count_lone_last++;
    end else begin
      pend = 1'b1;
      pend_pixel = pixel;
      held_open(pixel);
    end
  endfunction

  function automatic void cut_pixel(ref bit pend, ref pixel_t pend_pixel);
    if (pend) begin
      expect_pixel(cycle + Delay, pend_pixel);
      held_close(pend_pixel);
      pend = 1'b0;
      count_lone_cut++;
    end
  endfunction

  function automatic void model_step(beat_t long_beat, beat_t short_beat, bit enable, bit hold);
    bit long_sof = long_beat.valid && long_beat.user;
    bit short_sof = short_beat.valid && short_beat.user;
    bit length_error = 1'b0;
    bit ended_now = 1'b0;
    int claim_slot = -1;
    pixel_t pixel;

    // long start of frame, commit and mode
    if (long_sof) begin
      bit enable_commit = hold ? enable_last : enable;
      mode_e mode = enable_commit ? MODE_STORE : (enable_last ? MODE_DROP : MODE_PASS);
      cut_pixel(long_pend, long_pend_pixel);
      if (mode == MODE_DROP) expect_event(EvOffDrop);
      if (mode == MODE_PASS && short_merged) begin
        cut_pixel(short_pend, short_pend_pixel);
        short_merged = 1'b0;
        expect_event(EvShortDrop);
        count_ended++;
        ended_now = 1'b1;
      end
      long_mode   = mode;
      enable_last = enable_commit;
      long_frame  = -1;
      if (mode == MODE_STORE) begin
        long_frame = next_frame++;
        frame_error_line[long_frame] = -1;
        long_x = 0;
        long_y = 0;
        long_width = -1;
        long_error = 1'b0;
      end
    end

    // short start of frame, paired with the long frame started last
    if (short_sof) begin
      if (long_sof) count_same_clock++;
      if (ended_now && long_mode != MODE_STORE) count_double_drop++;
      if (short_merged) cut_pixel(short_pend, short_pend_pixel);
      short_seen   = 1'b1;
      short_merged = (long_mode == MODE_STORE);
      if (short_merged) begin
        short_frame = long_frame;
        short_y = 0;
        short_line_first = 1'b1;
      end else begin
        expect_event(EvShortDrop);
      end
    end

    // the slot that the long beat claims in this clock, if any
    if (long_beat.valid && long_mode == MODE_STORE && !long_error) begin
      if (long_width < 0) length_error = long_x == Width;
      else length_error = long_x == long_width || (long_beat.last && long_x < long_width - 1);
      // the first beat of a line claims its slot even when it breaks the length rule
      if (long_x == 0) claim_slot = next_slot;
      if (claim_slot >= 0 && long_y == 0) frame_first_slot[long_frame] = claim_slot;
    end

    // short beat of a merged frame
    if (short_beat.valid && short_merged) begin
      bit has_long;
      if (short_line_first) begin
        int error_line = frame_error_line[short_frame];
        short_x = 0;
        short_slot = (frame_first_slot[short_frame] + short_y) % Lines;
        // a claim in the clock of the lookup takes the slot first
        short_match = slot_used[short_slot] && slot_frame[short_slot] == short_frame &&
            slot_line[short_slot] == short_y && slot_end[short_slot] >= 0 &&
            slot_end[short_slot] < cycle && (error_line < 0 || short_y < error_line) &&
            claim_slot != short_slot;
        if (short_match) begin
          slot_matched[short_slot] = 1'b1;
          count_matched_lines++;
        end
        short_line_missed = 1'b0;
      end
      has_long = short_match && claim_slot != short_slot && short_x < slot_length[short_slot];
      if (has_long) count_hits++;
      else if (!short_line_missed) begin
        expect_event(EvMiss);
        short_line_missed = 1'b1;
      end
      pixel = '{short_beat.user, short_beat.last, 1'b1, short_beat.data};
      take_pixel(short_pend, short_pend_pixel, pixel);
      count_in[1]++;
      short_x++;
      short_line_first = short_beat.last;
      if (short_beat.last) short_y++;
    end

    // passed-through long beat
    if (long_beat.valid && long_mode == MODE_PASS) begin
      pixel = '{long_beat.user, long_beat.last, 1'b0, long_beat.data};
      take_pixel(long_pend, long_pend_pixel, pixel);
      count_in[0]++;
    end

    // stored long beat
    if (long_beat.valid && long_mode == MODE_STORE && !long_error) begin
      if (claim_slot >= 0) begin
        if (slot_used[claim_slot] && !slot_matched[claim_slot]) expect_event(EvUnmerged);
        slot_used[claim_slot] = 1'b1;
        slot_matched[claim_slot] = 1'b0;
        slot_frame[claim_slot] = long_frame;
        slot_line[claim_slot] = long_y;
        slot_length[claim_slot] = 0;
        slot_end[claim_slot] = -1;
        if (short_match && short_slot == claim_slot) short_match = 1'b0;
        long_slot = claim_slot;
        next_slot = (next_slot + 1) % Lines;
      end
      if (length_error) begin
        long_error = 1'b1;
        frame_error_line[long_frame] = long_y;
        expect_event(EvLongError);
      end else begin
        slot_length[long_slot]++;
        if (long_beat.last) begin
          slot_end[long_slot] = cycle;
          if (long_width < 0) long_width = long_x + 1;
          long_x = 0;
          long_y++;
        end else begin
          long_x++;
        end
      end
    end
  endfunction

  // outputs against the model
  function automatic void check_outputs(bit start_expected);
    int kind_bits[Events];
    kind_bits[EvMiss] = hdr_regs_events.miss;
    kind_bits[EvLongError] = hdr_regs_events.long_error;
    kind_bits[EvUnmerged] = hdr_regs_events.unmerged;
    kind_bits[EvShortDrop] = hdr_regs_events.short_drop;
    kind_bits[EvOffDrop] = hdr_regs_events.off_drop;

    if (expected.exists(cycle)) begin
      pixel_t pixel = expected[cycle];
      expected.delete(cycle);
      if (!hdr_fc_valid) begin
        fail("output beat missing");
      end else begin
        count_out[pixel.merged]++;
        if (hdr_fc_user !== pixel.user || hdr_fc_last !== pixel.last)
          fail($sformatf(
               "tuser/tlast %b%b, expected %b%b", hdr_fc_user, hdr_fc_last, pixel.user, pixel.last
               ));
        if (hdr_fc_merged !== pixel.merged)
          fail($sformatf("mark %b, expected %b", hdr_fc_merged, pixel.merged));
        if (!pixel.merged && hdr_fc_data !== pixel.data)
          fail($sformatf("passed-through data %h, expected %h", hdr_fc_data, pixel.data));
        if (pixel.merged && (hdr_fc_data[AXIS_DATA_W-1:2*PIX_W] !== '0 || $isunknown(hdr_fc_data)))
          fail($sformatf("merged data %h", hdr_fc_data));
      end
    end else if (hdr_fc_valid !== 1'b0) begin
      fail("output beat not due");
    end

    begin
      bit held_expected = 1'b0;
      bit held_merged = 1'b0;
      foreach (held_windows[index]) begin
        if (held_windows[index].first_cycle <= cycle &&
            (held_windows[index].open || cycle <= held_windows[index].last_cycle) &&
            held_windows[index].ahead < cycle) begin
          held_expected = 1'b1;
          held_merged = held_windows[index].merged;
        end
      end
      while (held_windows.size() != 0 && !held_windows[0].open && held_windows[0].last_cycle < cycle)
        void'(held_windows.pop_front());
      if (hdr_fc_sof_held !== held_expected)
        fail($sformatf("start of frame held %b, expected %b", hdr_fc_sof_held, held_expected));
      if (held_expected) count_held[held_merged]++;
    end

    if (hdr_regs_events.start !== start_expected) fail("HDR_START not with its start of frame");
    for (int kind = 0; kind < Events; kind++) begin
      if (kind_bits[kind]) begin
        count_events[kind]++;
        if (event_due[kind].size() == 0) fail($sformatf("event %0d without a cause", kind));
        else void'(event_due[kind].pop_front());
      end
      if (event_due[kind].size() != 0 && cycle > event_due[kind][0] + EventWindow) begin
        fail($sformatf("event %0d of cycle %0d not raised", kind, event_due[kind][0]));
        void'(event_due[kind].pop_front());
      end
    end
  endfunction

  // clock by clock: compare, advance the model, drive the next clock
  initial begin
    int run_cycles;
    int seed;

    if (!$value$plusargs("profile=%s", profile)) profile = "normal";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    frames = 30;
    gap_pct = 20;
    enable_pct = 100;
    hold_pct = 0;
    error_pct = 0;
    cut_pct = 0;
    tiny_pct = 0;
    stagger_lines = 1;
    fixed_width = 0;
    frame_blank = 5;
    held_pct = 0;
    early_sof = 1'b0;
    independent = 1'b0;
    with_reset = 1'b0;
    unique case (profile)
      "normal": begin
        gap_pct = 10;
        fixed_width = $urandom_range(8, Width);
        stagger_lines = $urandom_range(1, 2);
      end
      "modes": begin
        enable_pct = 60;
        hold_pct = 25;
        cut_pct = 35;
        stagger_lines = $urandom_range(0, 2);
      end
      "early": begin
        gap_pct = 10;
        fixed_width = $urandom_range(8, Width);
        stagger_lines = $urandom_range(1, 2);
        // the short frame before has ended when the next one starts early
        frame_blank = 250;
        early_sof = 1'b1;
      end
      "errors": begin
        enable_pct = 85;
        error_pct = 40;
        cut_pct = 25;
        stagger_lines = $urandom_range(1, 4);
      end
      "abnormal": begin
        frames = 50;
        enable_pct = 60;
        hold_pct = 15;
        error_pct = 20;
        cut_pct = 25;
        tiny_pct = 20;
        gap_pct = 35;
        independent = 1'b1;
      end
      "held": begin
        enable_pct = 60;
        cut_pct = 35;
        held_pct = 60;
        stagger_lines = $urandom_range(1, 2);
      end
      "reset": begin
        enable_pct = 70;
        hold_pct = 10;
        cut_pct = 25;
        with_reset = 1'b1;
      end
      default: $fatal(1, "unknown profile %s", profile);
    endcase

    regs_hdr_cfg = '0;
    build_plans();
    run_cycles = long_plan.size() + DrainCycles;
    model_reset();
    next_frame = 0;

    for (cycle = 0; cycle < run_cycles; cycle++) begin
      automatic beat_t long_beat = cycle < long_plan.size() ? long_plan[cycle] : '0;
      automatic beat_t short_beat = cycle < short_plan.size() ? short_plan[cycle] : '0;
      automatic bit reset = cycle < reset_plan.size() ? reset_plan[cycle] : 1'b0;
      automatic int last = enable_plan.size() - 1;
      automatic bit enable = enable_plan[cycle<last?cycle : last];
      automatic bit hold = cycle < hold_plan.size() ? hold_plan[cycle] : 1'b0;
      automatic logic [PIX_W-1:0] knee = knee_plan[cycle<last?cycle : last];

      rst_n <= !reset;
      s_axis_video_tvalid <= long_beat.valid;
      s_axis_video_tuser <= long_beat.user;
      s_axis_video_tlast <= long_beat.last;
      s_axis_video_tdata <= long_beat.data;
      s_axis_short_tvalid <= short_beat.valid;
      s_axis_short_tuser <= short_beat.user;
      s_axis_short_tlast <= short_beat.last;
      s_axis_short_tdata <= short_beat.data;
      regs_hold <= hold;
      regs_hdr_cfg.enable <= enable;
      regs_hdr_cfg.knee <= knee;
      regs_hdr_cfg.ratio <= HDR_RATIO_MAX;

      @(posedge clk);
      if (!rst_n) begin
        if (s_axis_video_tready !== 1'b0 || s_axis_short_tready !== 1'b0)
          fail("tready high in reset");
        if (cycle > 3) count_resets++;
        model_reset();
      end else begin
        if (s_axis_video_tready !== 1'b1 || s_axis_short_tready !== 1'b1)
          fail("tready low out of reset");
        check_outputs(long_beat.valid && long_beat.user);
        model_step(long_beat, short_beat, enable, hold);
      end
      #0.1;
    end

    if (expected.size() != 0) fail($sformatf("%0d pixels never sent", expected.size()));
    for (int kind = 0; kind < Events; kind++) begin
      if (event_due[kind].size() != 0) fail($sformatf("event %0d never raised", kind));
    end

    // every profile must reach what it is run for
    if (count_in[0] == 0 || count_pairs == 0 || count_lone_last == 0)
      fail("pass, pair or lone pixel with tlast not reached");
    if (cut_pct != 0 && count_lone_cut == 0) fail("no lone pixel cut by a start of frame");
    if (profile != "modes" && profile != "reset" && (count_in[1] == 0 || count_hits == 0))
      fail("no merged pixel with a long pixel");
    if (profile == "normal" && (count_events[EvMiss] != 0 || count_events[EvUnmerged] != 0))
      fail("misses or unmerged lines with a stagger in range");
    if (profile == "early" && (count_same_clock != frames || count_events[EvMiss] != frames ||
        count_hits == 0))
      fail("misses other than the first line of each frame, whose first beat meets the claim");
    if (profile == "modes" && (count_events[EvOffDrop] == 0 || count_events[EvShortDrop] == 0))
      fail("no mode change reached");
    if (profile == "errors" && count_events[EvLongError] == 0) fail("no length error reached");
    if (profile == "abnormal" &&
        (count_ended == 0 || count_same_clock == 0 || count_double_drop == 0))
      fail("no merged frame ended by a long frame, no starts in one clock, or no two drops in one");
    if (profile == "reset" && count_resets == 0) fail("no reset in traffic");
    if (profile == "held" && (count_held[0] == 0 || count_held[1] == 0))
      fail("no start of frame held in a passed-through and in a merged frame");

    $display("hdr %s seed %0d: %0d cycles, beats in pass %0d merged %0d, out pass %0d merged %0d",
             profile, seed, run_cycles, count_in[0], count_in[1], count_out[0], count_out[1]);
    $display("  pairs %0d, lone with tlast %0d, lone cut %0d", count_pairs, count_lone_last,
             count_lone_cut);
    $display("  merged frames ended %0d, starts in one clock %0d, two drops in one clock %0d",
             count_ended, count_same_clock, count_double_drop);
    $display("  matched lines %0d, long pixels %0d, resets %0d", count_matched_lines, count_hits,
             count_resets);
    $display("  start of frame held: pass %0d clocks, merged %0d clocks", count_held[0],
             count_held[1]);
    $display("  events miss %0d long_error %0d unmerged %0d short_drop %0d off_drop %0d",
             count_events[EvMiss], count_events[EvLongError], count_events[EvUnmerged],
             count_events[EvShortDrop], count_events[EvOffDrop]);
    if (failures != 0) $fatal(1, "hdr %s seed %0d: %0d failures", profile, seed, failures);
    $display("hdr %s seed %0d: passed", profile, seed);
    $finish;
  end

endmodule

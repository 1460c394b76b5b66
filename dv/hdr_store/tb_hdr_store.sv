`timescale 1ns / 1ps

module tb_hdr_store
  import egb_pkg::*;
  import egb_hdr_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MAX_WIDTH = 64,
    parameter int unsigned HDR_LINES = 4
    /* verilator lint_on VARHIDDEN */
);

  localparam int unsigned SLOT_W = $clog2(HDR_LINES);
  localparam int WatchdogCycles = 5_000_000;

  // dut
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic ctrl_store_long_valid = 1'b0;
  logic ctrl_store_long_claim = 1'b0;
  egb_hdr_tag_t ctrl_store_long_tag = '0;
  logic [HDR_PIX_W-1:0] ctrl_store_long_pix = '0;
  logic ctrl_store_long_end = 1'b0;
  logic ctrl_store_long_abort = 1'b0;
  logic [SLOT_W-1:0] store_ctrl_next_slot;
  logic ctrl_store_short_valid = 1'b0;
  logic ctrl_store_short_first = 1'b0;
  logic ctrl_store_short_allow = 1'b0;
  logic [SLOT_W-1:0] ctrl_store_short_slot = '0;
  egb_hdr_tag_t ctrl_store_short_tag = '0;
  logic store_ctrl_valid;
  logic store_ctrl_hit;
  logic [HDR_PIX_W-1:0] store_ctrl_pix;
  logic store_ctrl_unmerged;

  egb_hdr_store #(
      .MAX_WIDTH(MAX_WIDTH),
      .HDR_LINES(HDR_LINES)
  ) dut (
      .*
  );

  always #1 clk = !clk;

  int failures = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 20) $error("%0t: %s", $time, text);
  endfunction

  // reference model of the line store, from the rules of the control and store split
  class store_model;
    bit valid[HDR_LINES];
    bit ended[HDR_LINES];
    bit pending[HDR_LINES];
    egb_hdr_tag_t tag[HDR_LINES];
    int length[HDR_LINES];
    logic [HDR_PIX_W-1:0] pix[HDR_LINES][MAX_WIDTH];
    int next_slot;
    bit open;
    int open_slot;
    bit short_live;
    int short_slot;
    int short_position;

    // events, for the coverage counts
    bit matched;
    bit killed;

    function void reset();
      foreach (valid[slot]) begin
        valid[slot]   = 1'b0;
        ended[slot]   = 1'b0;
        pending[slot] = 1'b0;
      end
      next_slot = 0;
      open = 1'b0;
      short_live = 1'b0;
      short_slot = 0;
      short_position = 0;
    endfunction

    function new();
      foreach (tag[slot]) tag[slot] = '0;
      reset();
    endfunction

    // one clock of inputs: the result of its short pixel and the unmerged pulse it causes
    function void clock(output bit result_hit, output logic [HDR_PIX_W-1:0] result_pix,
                        output bit unmerged);
      bit claim;
      claim = ctrl_store_long_valid && ctrl_store_long_claim;
      matched = 1'b0;
      killed = 1'b0;
      result_hit = 1'b0;
      result_pix = '0;

      // short side, against the slots as they were before this clock
      if (ctrl_store_short_valid && ctrl_store_short_first) begin
        int slot = int'(ctrl_store_short_slot);
        short_live = ctrl_store_short_allow && valid[slot] && ended[slot] &&
            (tag[slot] == ctrl_store_short_tag) && !(claim && (next_slot == slot));
        short_slot = slot;
        short_position = 0;
        if (short_live) pending[slot] = 1'b0;
        matched = short_live;
      end else if (short_live && claim && (next_slot == short_slot)) begin
        short_live = 1'b0;
        killed = 1'b1;
      end
      if (ctrl_store_short_valid) begin
        if (short_live && (short_position < length[short_slot])) begin
          result_hit = 1'b1;
          result_pix = pix[short_slot][short_position];
        end
        short_position++;
      end

      // long side
      unmerged = claim && valid[next_slot] && pending[next_slot];
      if (claim) begin
        valid[next_slot] = 1'b1;
        tag[next_slot] = ctrl_store_long_tag;
        ended[next_slot] = 1'b0;
        pending[next_slot] = 1'b1;
        length[next_slot] = 0;
        open = 1'b1;
        open_slot = next_slot;
        next_slot = (next_slot + 1) % HDR_LINES;
      end
      if (ctrl_store_long_abort) begin
        open = 1'b0;
      end else if (ctrl_store_long_valid && open) begin
        if (length[open_slot] >= MAX_WIDTH) $fatal(1, "testbench: long line past MAX_WIDTH");
        pix[open_slot][length[open_slot]] = ctrl_store_long_pix;
        length[open_slot]++;
        if (ctrl_store_long_end) begin
          ended[open_slot] = 1'b1;
          open = 1'b0;
        end
      end
    endfunction
  endclass

  store_model model = new();

  // expected results, three clocks deep, and the unmerged pulse one clock deep
  bit [2:0] expect_valid;
  bit [2:0] expect_hit;
  logic [2:0][HDR_PIX_W-1:0] expect_pix;
  bit expect_unmerged;

  // counts
  longint cycles = 0;
  longint results = 0;
  longint hits = 0;
  longint hits_ram = 0;
  longint hits_first = 0;
  longint hits_last_word = 0;
  longint line_matches = 0;
  longint kills = 0;
  longint unmerged_pulses = 0;
  longint misses_wide = 0;
  longint chase_hits = 0;
  longint chase_lookups = 0;
  longint same_end_lookups = 0;
  longint same_claim_lookups = 0;
  longint wrong_tag_lookups = 0;
  longint barred_lookups = 0;
  longint in_order_lookups = 0;
  longint long_lines = 0;
  longint long_full_lines = 0;
  longint long_aborts = 0;
  longint long_bare_aborts = 0;
  longint long_claim_aborts = 0;
  longint long_cuts = 0;
  longint long_orphans = 0;
  longint short_cuts = 0;
  longint short_wide_lines = 0;
  longint resets = 0;
  longint first_clock_beats = 0;
  longint checker_writes = 0;
  longint checker_steps = 0;
  longint reads_held = 0;
  longint reads_dropped = 0;
  int read_wait = 0;
  int read_wait_max = 0;

  // chase bookkeeping, set by the stimulus
  bit chase_now = 1'b0;
  bit chase_lookup = 1'b0;

  // compare and advance the model at every rising edge
  always @(posedge clk) begin
    bit hit;
    logic [HDR_PIX_W-1:0] pix;
    bit unmerged;

    if (!rst_n) begin
      if (store_ctrl_valid !== 1'b0 || store_ctrl_hit !== 1'b0 || store_ctrl_unmerged !== 1'b0) begin
        fail("results not cleared in reset");
      end
      model.reset();
      expect_valid = '0;
      expect_hit = '0;
      expect_unmerged = 1'b0;
    end else begin
      if (store_ctrl_next_slot !== SLOT_W'(model.next_slot)) begin
        fail($sformatf("next slot %0d, expected %0d", store_ctrl_next_slot, model.next_slot));
      end
      if (store_ctrl_valid !== expect_valid[2]) begin
        fail($sformatf("result valid %b, expected %b", store_ctrl_valid, expect_valid[2]));
      end
      if (store_ctrl_hit !== expect_hit[2]) begin
        fail($sformatf("result hit %b, expected %b", store_ctrl_hit, expect_hit[2]));
      end else if (expect_hit[2] && (store_ctrl_pix !== expect_pix[2])) begin
        fail($sformatf("long pixel %h, expected %h", store_ctrl_pix, expect_pix[2]));
      end
      if (store_ctrl_unmerged !== expect_unmerged) begin
        fail($sformatf("unmerged %b, expected %b", store_ctrl_unmerged, expect_unmerged));
      end
      if (expect_valid[2]) results++;
      if (store_ctrl_unmerged === 1'b1) unmerged_pulses++;

      // coverage of the checker's antecedents
      if (dut.u_hdr_store_chk.write_due_q === 1'b1) checker_writes++;
      if (dut.read_load_s1 && !dut.short_lookup_s1 && dut.short_hit_s1) checker_steps++;

      // the read port under load
      if (dut.read_pending_q && dut.write_valid_q) reads_held++;
      if (dut.read_busy_q && dut.read_load_s1 && dut.short_lookup_s1) reads_dropped++;
      read_wait = (dut.read_pending_q && !dut.ram_read && !dut.read_load_s1) ? read_wait + 1 : 0;
      if (read_wait > read_wait_max) read_wait_max = read_wait;

      model.clock(hit, pix, unmerged);
      if (model.matched) line_matches++;
      if (model.killed) kills++;
      if (hit) begin
        hits++;
        if (model.short_position - 1 >= 12) hits_ram++;
        if (model.short_position == 1) hits_first++;
        if (model.short_position == model.length[model.short_slot]) hits_last_word++;
        if (chase_lookup) chase_hits++;
      end
      if (ctrl_store_short_valid && model.short_position > MAX_WIDTH && model.short_live) begin
        misses_wide++;
      end
      expect_valid = {expect_valid[1:0], ctrl_store_short_valid};
      expect_hit = {expect_hit[1:0], hit};
      expect_pix = {expect_pix[1:0], pix};
      expect_unmerged = unmerged;
    end
    cycles++;
  end

  // stimulus
  int long_pct = 100;
  int short_pct = 100;
  int length_mix = 0;
  int abort_pct = 3;
  int short_cut_permille = 5;
  int orphan_pct = 5;
  int lines_per_frame = 8;

  bit long_in_line = 1'b0;
  int long_position = 0;
  int long_length = 0;
  int long_abort_at = -1;
  int long_cut_at = -1;
  int long_slot = 0;
  egb_hdr_tag_t long_tag = '0;
  logic [HDR_SEQ_W-1:0] frame_seq = '0;
  logic [COORD_W-1:0] line_number = '0;

  bit short_in_line = 1'b0;
  int short_left = 0;

  // ended long lines in order, for lookups in the order of the lines
  typedef struct {
    int slot;
    egb_hdr_tag_t tag;
  } ended_line_t;
  ended_line_t ended_lines[$];
  bit in_order = 1'b0;

  function automatic int pick_length(bit for_short, int wanted);
    int pick;
    pick = $urandom_range(0, 99);
    if (length_mix == 1) begin
      // dense writes: lines that end just past a word
      int past_last_word;
      past_last_word = (MAX_WIDTH / 12) * 12 + 1;
      if (past_last_word > MAX_WIDTH) past_last_word = MAX_WIDTH;
      pick = $urandom_range(0, 3);
      if (pick == 0) return 13;
      if (pick == 1) return 24;
      if (pick == 2) return 25;
      return past_last_word;
    end
    if (length_mix == 2) begin
      // full lines of the default size, a few short ones and short lines past the end
      if (pick < 75) return (for_short && wanted > 0) ? wanted : MAX_WIDTH;
      if (pick < 85) return for_short ? $urandom_range(MAX_WIDTH, MAX_WIDTH + 30) : MAX_WIDTH;
      return $urandom_range(1, 40);
    end
    if (pick < 10) return $urandom_range(1, 3);
    if (pick < 25) return $urandom_range(11, 14);
    if (pick < 35) return $urandom_range(23, 26);
    if (for_short) begin
      if (pick < 50 && wanted > 0) return wanted;
      if (pick < 62) return $urandom_range(MAX_WIDTH, MAX_WIDTH + 30);
    end else begin
      if (pick < 50) return MAX_WIDTH;
    end
    return $urandom_range(1, MAX_WIDTH);
  endfunction

  // inputs of one clock, driven after the falling edge
  task automatic drive_long();
    bit valid;
    bit start;
    valid = ($urandom_range(0, 99) < long_pct);
    ctrl_store_long_valid = valid;
    ctrl_store_long_claim = valid ? 1'b0 : 1'($urandom_range(0, 1));
    ctrl_store_long_end = valid ? 1'b0 : 1'($urandom_range(0, 1));
    ctrl_store_long_abort = 1'b0;
    ctrl_store_long_tag = egb_hdr_tag_t'($urandom);
    ctrl_store_long_pix = HDR_PIX_W'($urandom);
    chase_now = 1'b0;

    if (!valid) begin
      // an open line cut without a beat
      if (long_in_line && ($urandom_range(0, 999) < 2 * abort_pct)) begin
        ctrl_store_long_abort = 1'b1;
        long_in_line = 1'b0;
        long_bare_aborts++;
      end
      return;
    end

    // a beat with no open line, which stores nothing
    if (!long_in_line && ($urandom_range(0, 99) < orphan_pct)) begin
      ctrl_store_long_end = 1'($urandom_range(0, 1));
      long_orphans++;
      return;
    end

    start = !long_in_line || (long_position == long_cut_at);
    if (long_in_line && start) long_cuts++;
    if (start) begin
      if ($urandom_range(0, 99) < 100 / lines_per_frame) begin
        frame_seq++;
        line_number = '0;
      end else begin
        line_number++;
      end
      long_tag = '{seq: frame_seq, line: line_number};
      long_slot = model.next_slot;
      long_length = pick_length(1'b0, 0);
      long_position = 0;
      long_abort_at = ($urandom_range(0, 99) < abort_pct) ? $urandom_range(0, long_length - 1) : -1;
      if ($urandom_range(0, 99) < abort_pct / 2) long_abort_at = 0;
      long_cut_at = (long_length > 1 && $urandom_range(0, 99) < abort_pct) ?
          $urandom_range(1, long_length - 1) : -1;
      long_in_line = 1'b1;
      ctrl_store_long_claim = 1'b1;
      ctrl_store_long_tag = long_tag;
      long_lines++;
      if (long_abort_at == 0) long_claim_aborts++;
    end

    if (long_position == long_abort_at) begin
      ctrl_store_long_abort = 1'b1;
      long_in_line = 1'b0;
      long_aborts++;
    end else if (long_position == long_length - 1) begin
      ctrl_store_long_end = 1'b1;
      long_in_line = 1'b0;
      chase_now = 1'b1;
      if (long_length == MAX_WIDTH) long_full_lines++;
    end
    long_position++;
  endtask

  task automatic drive_short(bit chase_ready, int ended_slot, egb_hdr_tag_t ended_tag);
    bit valid;
    bit start;
    int slot;
    int pick;
    int wanted;
    egb_hdr_tag_t tag;
    valid = ($urandom_range(0, 99) < short_pct);
    ctrl_store_short_valid = valid;
    ctrl_store_short_first = valid ? 1'b0 : 1'($urandom_range(0, 1));
    ctrl_store_short_allow = 1'($urandom_range(0, 1));
    ctrl_store_short_slot = SLOT_W'($urandom);
    ctrl_store_short_tag = egb_hdr_tag_t'($urandom);
    // in order, a short line waits for a long line that has ended
    if (valid && !short_in_line && in_order && (ended_lines.size() == 0)) begin
      valid = 1'b0;
      ctrl_store_short_valid = 1'b0;
    end
    if (!valid) return;

    start = !short_in_line || ($urandom_range(0, 999) < short_cut_permille);
    if (short_in_line && start) short_cuts++;
    if (start) begin
      chase_lookup = 1'b0;
      pick = $urandom_range(0, 99);
      slot = $urandom_range(0, HDR_LINES - 1);
      tag = model.tag[slot];
      ctrl_store_short_allow = 1'b1;
      if (!in_order && ctrl_store_long_valid && ctrl_store_long_end && pick < 40) begin
        // the long line ends in this clock, too early to match
        slot = long_slot;
        tag  = long_tag;
        same_end_lookups++;
      end else if (!in_order && ctrl_store_long_valid && ctrl_store_long_claim && pick < 40) begin
        // the slot is claimed in this clock
        slot = model.next_slot;
        tag  = model.tag[slot];
        same_claim_lookups++;
      end else if ((in_order || pick < 40) && ended_lines.size() > 0) begin
        ended_line_t line;
        chase_lookup = chase_ready && (ended_lines.size() == 1);
        line = ended_lines.pop_front();
        slot = line.slot;
        tag = line.tag;
        in_order_lookups++;
        if (chase_lookup) chase_lookups++;
      end else if (chase_ready && pick < 70) begin
        slot = ended_slot;
        tag = ended_tag;
        chase_lookup = 1'b1;
        chase_lookups++;
        void'(ended_lines.pop_back());
      end else if (pick < 75) begin
        // the line a slot holds
      end else if (pick < 85) begin
        tag.line[$urandom_range(0, COORD_W-1)] ^= 1'b1;
        wrong_tag_lookups++;
      end else if (pick < 90) begin
        ctrl_store_short_allow = 1'b0;
        barred_lookups++;
      end else begin
        tag = egb_hdr_tag_t'($urandom);
      end
      wanted = model.valid[slot] ? model.length[slot] : 0;
      short_left = pick_length(1'b1, wanted);
      if (short_left > MAX_WIDTH) short_wide_lines++;
      short_in_line = 1'b1;
      ctrl_store_short_first = 1'b1;
      ctrl_store_short_slot = SLOT_W'(slot);
      ctrl_store_short_tag = tag;
    end
    short_left--;
    if (short_left == 0) short_in_line = 1'b0;
  endtask

  task automatic step();
    bit chase_ready;
    int ended_slot;
    egb_hdr_tag_t ended_tag;
    chase_ready = chase_now;
    ended_slot  = long_slot;
    ended_tag   = long_tag;
    drive_long();
    drive_short(chase_ready, ended_slot, ended_tag);
    // a line that ends in this clock can be looked up in order from the next one
    if (chase_now) begin
      ended_lines.push_back('{slot: long_slot, tag: long_tag});
      if (ended_lines.size() > 2 * HDR_LINES) void'(ended_lines.pop_front());
    end
    @(negedge clk);
  endtask

  // reset in mid-clock, then beats on both sides in the first clock after it
  task automatic reset_block(int clocks);
    #0.3 rst_n = 1'b0;
    long_in_line = 1'b0;
    short_in_line = 1'b0;
    chase_now = 1'b0;
    ended_lines.delete();
    repeat (clocks) @(negedge clk);
    #0.3 rst_n = 1'b1;
    resets++;
    step_first_after_reset();
  endtask

  task automatic step_first_after_reset();
    bit chase_ready;
    chase_ready = 1'b0;
    long_pct = 100;
    short_pct = 100;
    // beats that are not first beats half the time
    long_in_line = 1'($urandom_range(0, 1));
    long_position = 5;
    long_length = 10;
    long_abort_at = -1;
    long_cut_at = -1;
    short_in_line = 1'($urandom_range(0, 1));
    short_left = 20;
    drive_long();
    drive_short(chase_ready, 0, '0);
    first_clock_beats++;
    @(negedge clk);
  endtask

  task automatic phase(int clocks, int long_rate, int short_rate, int mix);
    long_pct   = long_rate;
    short_pct  = short_rate;
    length_mix = mix;
    repeat (clocks) step();
  endtask

  initial begin
    int seed;
    int phase_clocks;
    int mode;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("clocks=%d", phase_clocks)) phase_clocks = 4000;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    void'($urandom(seed));

    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #0.3 rst_n = 1'b1;
    step_first_after_reset();

    if (mode == 1) begin
      // default size: full lines, one short line after each long line at the stagger
      lines_per_frame = 64;
      short_cut_permille = 0;
      orphan_pct = 0;
      in_order = 1'b1;
      phase(phase_clocks, 100, 100, 2);
      phase(phase_clocks, 90, 100, 2);
      reset_block(2);
      phase(phase_clocks, 100, 80, 2);
    end else begin
      phase(phase_clocks, 100, 100, 0);
      phase(phase_clocks, 100, 100, 1);
      phase(phase_clocks, 70, 100, 0);
      reset_block(1);
      phase(phase_clocks, 100, 60, 0);
      phase(phase_clocks, 100, 100, 1);
      phase(phase_clocks, 30, 30, 0);
      reset_block(3);
      phase(phase_clocks, 95, 95, 1);
      phase(phase_clocks, 50, 100, 0);
      phase(phase_clocks, 100, 50, 1);
      reset_block(2);
      phase(phase_clocks, 100, 100, 0);
    end
    phase(4, 0, 0, 0);

    // the stimulus must have reached every case it aims at
    if (hits == 0) fail("no hit");
    if (hits_ram == 0) fail("no hit on a word from the ram");
    if (hits_first == 0) fail("no hit on a first short pixel");
    if (hits_last_word == 0) fail("no hit on a long line's last pixel");
    if (chase_hits == 0) fail("no hit on a line looked up in the clock after its end");
    if (in_order_lookups == 0) fail("no lookup of the oldest ended line");
    if (mode == 0) begin
      if (same_end_lookups == 0) fail("no lookup in the clock of the line's end");
      if (same_claim_lookups == 0) fail("no lookup in the clock of a claim of the slot");
      if (wrong_tag_lookups == 0) fail("no lookup with a wrong tag");
      if (barred_lookups == 0) fail("no lookup that may not match");
      if (kills == 0) fail("no live short line whose slot was claimed");
      if (unmerged_pulses == 0) fail("no unmerged pulse");
      if (long_aborts == 0 || long_bare_aborts == 0 || long_cuts == 0) begin
        fail("no abort with a beat, abort without a beat or cut long line");
      end
      if (long_claim_aborts == 0) fail("no claim with abort");
      if (long_orphans == 0) fail("no long beat without an open line");
    end
    if (long_full_lines == 0) fail("no long line of MAX_WIDTH pixels");
    if (short_wide_lines == 0) fail("no short line longer than MAX_WIDTH");
    if (misses_wide == 0) fail("no short pixel past MAX_WIDTH on a live line");
    if (resets == 0 || first_clock_beats < 2) fail("no reset with beats in the next clock");
    if (checker_writes == 0) fail("checker saw no ram write");
    if (checker_steps == 0) fail("checker saw no hit stepping onto a read-ahead word");
    if (reads_held == 0) fail("no read held back by a write");
    if (mode == 0 && reads_dropped == 0) fail("no word of an earlier line dropped at a lookup");

    $display(
        "hdr store %0dx%0d seed %0d: %0d clocks, %0d results, %0d hits (%0d from ram, %0d first)",
        MAX_WIDTH, HDR_LINES, seed, cycles, results, hits, hits_ram, hits_first);
    $display("hdr store: %0d matches, %0d chase lookups with %0d hits, %0d kills, %0d unmerged",
             line_matches, chase_lookups, chase_hits, kills, unmerged_pulses);
    $display(
        "hdr store: lookups %0d in order, %0d at an end, %0d at a claim, %0d wrong tag, %0d barred",
        in_order_lookups, same_end_lookups, same_claim_lookups, wrong_tag_lookups, barred_lookups);
    $display(
        "hdr store: %0d long lines (%0d full), %0d aborts, %0d bare aborts, %0d claim aborts, %0d cuts",
        long_lines, long_full_lines, long_aborts, long_bare_aborts, long_claim_aborts, long_cuts);
    $display("hdr store: %0d long beats without a line", long_orphans);
    $display(
        "hdr store: %0d short cuts, %0d wide short lines, %0d resets, checker %0d writes %0d steps",
        short_cuts, short_wide_lines, resets, checker_writes, checker_steps);
    $display(
        "hdr store: reads %0d held by a write, %0d dropped at a lookup, longest wait %0d clocks",
        reads_held, reads_dropped, read_wait_max);
    if (failures == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d failures", failures);
    $finish;
  end

  // cycle watchdog, last so that the other processes keep their random seeds
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run not finished after %0d cycles, %0d failures", WatchdogCycles,
           failures);
  end

endmodule

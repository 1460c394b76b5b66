`timescale 1ns / 1ps

module tb_stats_gate;

  localparam int FramesAhead = 2;
  localparam int PhaseCycles = 2500;
  localparam int HeldClocks = 5;
  localparam int WatchdogCycles = 1_000_000;

  // dut
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic fc_gate_valid = 1'b0;
  logic gate_fc_ready;
  logic fc_gate_sof = 1'b0;
  logic gate_eng_valid;
  logic eng_gate_ready = 1'b0;
  logic stats_gate_start = 1'b0;
  logic denoise_gate_start = 1'b0;

  egb_stats_gate dut (.*);

  always #1 clk = !clk;

  int failures = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 10) $error("%0t: %s", $time, text);
  endfunction

  // reference model: frames that entered the engine and that each unit has not yet started
  int stats_ahead = 0;
  int denoise_ahead = 0;

  // outcome of the last clock, for the stimulus
  logic fc_taken_q = 1'b0;
  logic stats_start_q = 1'b0;
  logic denoise_start_q = 1'b0;
  logic held_q = 1'b0;

  // counts
  longint cycles = 0;
  longint beats_expected = 0;
  longint beats_fc = 0;
  longint beats_engine = 0;
  longint frames_entered = 0;
  longint stats_starts = 0;
  longint denoise_starts = 0;
  longint held_clocks = 0;
  int resets = 0;
  int releases = 0;
  int passed_while_full = 0;
  int offer_cover[FramesAhead+1][FramesAhead+1];
  int hold_cover[3];
  int start_with_entry[2];

  initial begin
    foreach (offer_cover[s, d]) offer_cover[s][d] = 0;
    foreach (hold_cover[n]) hold_cover[n] = 0;
    foreach (start_with_entry[n]) start_with_entry[n] = 0;
  end

  always @(negedge rst_n) begin
    stats_ahead   = 0;
    denoise_ahead = 0;
  end

  // compare and advance the model at every rising edge
  always @(posedge clk) begin
    bit   stats_full;
    bit   denoise_full;
    bit   hold;
    bit   want_valid;
    bit   want_ready;
    bit   entry;
    logic fc_taken;
    logic eng_taken;

    stats_full = (stats_ahead == FramesAhead);
    denoise_full = (denoise_ahead == FramesAhead);
    hold = fc_gate_sof && (stats_full || denoise_full);
    want_valid = fc_gate_valid && !hold;
    want_ready = eng_gate_ready && !hold;
    entry = want_valid && eng_gate_ready && fc_gate_sof;

    if (gate_eng_valid !== want_valid) begin
      fail($sformatf(
           "gate_eng_valid %b, expected %b (valid %b sof %b, frames behind %0d and %0d)",
           gate_eng_valid,
           want_valid,
           fc_gate_valid,
           fc_gate_sof,
           stats_ahead,
           denoise_ahead
           ));
    end

    // With no beat offered, a held sof leaves ready free, so only that clock accepts both values.
    if (gate_fc_ready !== want_ready && !(hold && !fc_gate_valid && gate_fc_ready === 1'b1)) begin
      fail($sformatf(
           "gate_fc_ready %b, expected %b (ready %b sof %b, frames behind %0d and %0d)",
           gate_fc_ready,
           want_ready,
           eng_gate_ready,
           fc_gate_sof,
           stats_ahead,
           denoise_ahead
           ));
    end

    fc_taken  = fc_gate_valid && gate_fc_ready;
    eng_taken = gate_eng_valid && eng_gate_ready;
    if (fc_taken !== eng_taken) begin
      fail($sformatf(
           "beat taken by the engine %b and from the frame controller %b", eng_taken, fc_taken));
    end
    if (want_valid && eng_gate_ready) beats_expected++;
    if (fc_taken === 1'b1) beats_fc++;
    if (eng_taken === 1'b1) beats_engine++;

    if (rst_n) begin
      // coverage
      if (fc_gate_valid && fc_gate_sof) offer_cover[stats_ahead][denoise_ahead]++;
      if (fc_gate_valid && hold) begin
        held_clocks++;
        if (stats_full && denoise_full) hold_cover[2]++;
        else if (denoise_full) hold_cover[1]++;
        else hold_cover[0]++;
      end
      if (entry && stats_gate_start) start_with_entry[0]++;
      if (entry && denoise_gate_start) start_with_entry[1]++;
      if (want_valid && !fc_gate_sof && (stats_full || denoise_full)) passed_while_full++;
      if (entry && held_q && (stats_start_q || denoise_start_q)) releases++;

      // stimulus must start only frames that entered
      if (stats_gate_start && stats_ahead == 0) fail("testbench: statistics start with no frame");
      if (denoise_gate_start && denoise_ahead == 0) fail("testbench: blender start with no frame");

      stats_ahead   = stats_ahead + int'(entry) - int'(stats_gate_start);
      denoise_ahead = denoise_ahead + int'(entry) - int'(denoise_gate_start);
      if (entry) frames_entered++;
      if (stats_gate_start) stats_starts++;
      if (denoise_gate_start) denoise_starts++;
    end

    fc_taken_q = fc_taken;
    stats_start_q = stats_gate_start;
    denoise_start_q = denoise_gate_start;
    held_q = fc_gate_valid && hold;
    cycles++;
  end

  // one clock of inputs, driven after the falling edge
  task automatic step(bit valid, bit sof, bit ready, bit stats_start, bit denoise_start);
    fc_gate_valid = valid;
    fc_gate_sof = sof;
    eng_gate_ready = ready;
    stats_gate_start = stats_start;
    denoise_gate_start = denoise_start;
    @(negedge clk);
  endtask

  task automatic expect_taken(bit want, string what);
    if (fc_taken_q !== want) fail($sformatf("%s: beat %s", what, want ? "not taken" : "taken"));
  endtask

  // reset in mid-clock, then a beat in the first clock after it
  task automatic reset_block(int clocks, bit sof);
    fc_gate_valid = 1'b0;
    stats_gate_start = 1'b0;
    denoise_gate_start = 1'b0;
    #0.3 rst_n = 1'b0;
    repeat (clocks) @(negedge clk);
    fc_gate_valid = 1'b1;
    fc_gate_sof = sof;
    eng_gate_ready = 1'b1;
    #0.3 rst_n = 1'b1;
    @(negedge clk);
    expect_taken(1'b1, "first clock after reset");
    resets++;
  endtask

  // random legal traffic
  // A beat that was offered and not taken stays offered unchanged, and a unit
  // starts a frame only while it has one that entered and that it has not started.
  task automatic random_phase(int clocks, int valid_pct, int sof_pct, int ready_pct, int stats_pct,
                              int denoise_pct);
    bit valid;
    bit sof;
    repeat (clocks) begin
      valid = fc_gate_valid;
      sof   = fc_gate_sof;
      if (!(fc_gate_valid && !fc_taken_q)) begin
        valid = ($urandom_range(0, 99) < valid_pct);
        sof   = ($urandom_range(0, 99) < sof_pct);
      end
      step(valid, sof, $urandom_range(0, 99) < ready_pct, stats_ahead > 0 && $urandom_range(0, 99
           ) < stats_pct, denoise_ahead > 0 && $urandom_range(0, 99) < denoise_pct);
    end
  endtask

  // one or both units fall two frames behind, the other keeps up
  task automatic case_behind(bit stats_late, bit denoise_late, string name);
    reset_block(3, 1'b1);
    step(1'b1, 1'b0, 1'b1, !stats_late, !denoise_late);
    expect_taken(1'b1, {name, ": second beat of frame 0"});
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, {name, ": frame 1 enters"});
    step(1'b1, 1'b0, 1'b1, !stats_late, !denoise_late);
    expect_taken(1'b1, {name, ": second beat of frame 1"});

    // later beats of a frame pass
    repeat (3) begin
      step(1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
      expect_taken(1'b1, {name, ": beat of frame 1 with two frames behind"});
    end
    step(1'b0, 1'b1, 1'b1, 1'b0, 1'b0);

    // frame 2 waits for the late units to start frame 0
    repeat (HeldClocks) begin
      step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
      expect_taken(1'b0, {name, ": frame 2 held"});
    end
    step(1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_taken(1'b0, {name, ": frame 2 held, engine not ready"});
    if (stats_late && denoise_late) begin
      step(1'b1, 1'b1, 1'b1, 1'b1, 1'b0);
      expect_taken(1'b0, {name, ": frame 2 held in the clock of the statistics start"});
      repeat (2) begin
        step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
        expect_taken(1'b0, {name, ": frame 2 held by the blender alone"});
      end
      step(1'b1, 1'b1, 1'b1, 1'b0, 1'b1);
      expect_taken(1'b0, {name, ": frame 2 held in the clock of the blender start"});
    end else begin
      step(1'b1, 1'b1, 1'b1, stats_late, denoise_late);
      expect_taken(1'b0, {name, ": frame 2 held in the clock of the start"});
    end
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, {name, ": frame 2 released in the clock after the start"});

    // frames 1 and 2 now ahead, so frame 3 waits for frame 1 to start
    step(1'b1, 1'b0, 1'b1, !stats_late, !denoise_late);
    expect_taken(1'b1, {name, ": second beat of frame 2"});
    repeat (HeldClocks) begin
      step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
      expect_taken(1'b0, {name, ": frame 3 held"});
    end
    step(1'b1, 1'b1, 1'b1, stats_late, denoise_late);
    expect_taken(1'b0, {name, ": frame 3 held in the clock of the start"});
    step(1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    expect_taken(1'b0, {name, ": frame 3 with the engine not ready"});
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, {name, ": frame 3 released"});
    step(1'b0, 1'b0, 1'b1, !stats_late, !denoise_late);
  endtask

  // starts in the same clock as a frame entering
  task automatic case_start_with_entry();
    reset_block(2, 1'b1);
    step(1'b1, 1'b1, 1'b1, 1'b1, 1'b1);
    expect_taken(1'b1, "frame 1 enters as both units start frame 0");
    step(1'b1, 1'b1, 1'b1, 1'b1, 1'b0);
    expect_taken(1'b1, "frame 2 enters as the statistics unit starts frame 1");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b0, "frame 3 held by the blender");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b1);
    expect_taken(1'b0, "frame 3 held in the clock of the blender start");
    step(1'b1, 1'b1, 1'b1, 1'b1, 1'b0);
    expect_taken(1'b1, "frame 3 enters as the statistics unit starts frame 2");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b0, "frame 4 held by the blender");
    step(1'b1, 1'b1, 1'b1, 1'b1, 1'b1);
    expect_taken(1'b0, "frame 4 held in the clock of both starts");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, "frame 4 released");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b0, "frame 5 held by the blender");
    step(1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
  endtask

  // reset while both units are two behind and a first beat is held
  task automatic case_reset();
    reset_block(2, 1'b1);
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, "frame 1 enters");
    repeat (HeldClocks) begin
      step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
      expect_taken(1'b0, "frame 2 held before reset");
    end
    reset_block(3, 1'b1);
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, "second frame after reset");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b0, "third frame after reset held");
    step(1'b1, 1'b1, 1'b1, 1'b1, 1'b1);
    expect_taken(1'b0, "third frame after reset held in the clock of the starts");
    step(1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    expect_taken(1'b1, "third frame after reset released");

    // a beat that is not a first beat in the first clock after reset
    reset_block(1, 1'b0);
    step(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  initial begin
    static int rates[4] = '{1, 4, 20, 70};
    #0.2 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case_behind(1'b1, 1'b0, "statistics two behind");
    case_behind(1'b0, 1'b1, "blender two behind");
    case_behind(1'b1, 1'b1, "both two behind");
    case_start_with_entry();
    case_reset();
    if (failures != 0) $display("directed cases: %0d failures", failures);

    foreach (rates[s]) begin
      foreach (rates[d]) begin
        random_phase(PhaseCycles, $urandom_range(30, 100), $urandom_range(5, 60), $urandom_range(
                     40, 100), rates[s], rates[d]);
        random_phase(PhaseCycles / 5, 100, 100, 100, rates[s], rates[d]);
        if ($urandom_range(0, 3) == 0) reset_block($urandom_range(1, 3), 1'($urandom_range(0, 1)));
      end
    end
    step(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);

    // the stimulus must have reached every case it aims at
    foreach (offer_cover[s, d]) begin
      if (offer_cover[s][d] == 0) begin
        fail($sformatf("no first beat offered with %0d and %0d frames behind", s, d));
      end
    end
    if (hold_cover[0] == 0) fail("no beat held by the statistics unit alone");
    if (hold_cover[1] == 0) fail("no beat held by the blender alone");
    if (hold_cover[2] == 0) fail("no beat held by both");
    if (start_with_entry[0] == 0) fail("no statistics start as a frame entered");
    if (start_with_entry[1] == 0) fail("no blender start as a frame entered");
    if (releases == 0) fail("no held beat released in the clock after a start");
    if (passed_while_full == 0) fail("no later beat of a frame offered with two frames behind");
    if (beats_fc != beats_expected || beats_engine != beats_expected) begin
      fail($sformatf(
           "%0d beats from the frame controller and %0d to the engine, expected %0d",
           beats_fc,
           beats_engine,
           beats_expected
           ));
    end

    $display("stats gate: %0d clocks, %0d beats, %0d frames, %0d and %0d starts, %0d held clocks",
             cycles, beats_engine, frames_entered, stats_starts, denoise_starts, held_clocks);
    $display("stats gate: holds %0d by statistics, %0d by blender, %0d by both, %0d releases",
             hold_cover[0], hold_cover[1], hold_cover[2], releases);
    $display("stats gate: %0d later beats passed with two frames behind, %0d resets",
             passed_while_full, resets);
    foreach (offer_cover[s]) begin
      $display("stats gate: first beats offered, statistics %0d behind: %0d %0d %0d", s,
               offer_cover[s][0], offer_cover[s][1], offer_cover[s][2]);
    end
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

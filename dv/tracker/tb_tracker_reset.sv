module tb_tracker_reset;
  import egb_pkg::*;

  localparam string STIM_PATH = "build/tracker_reset/stim.txt";
  localparam int unsigned READY_TIMEOUT = 1000;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned IDLE_CYCLES = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic eng_trk_valid = 1'b0;
  egb_track_sample_t eng_trk_sample = '0;
  egb_snap_t [1:0] eng_snap = '0;
  egb_gain_t trk_eng_gain;
  logic trk_eng_ready;
  logic [GAIN_W-1:0] trk_regs_gain;

  egb_snap_t snap;
  int stim_file;
  int kind;
  int fields[10];
  int frames_checked = 0;
  int resets = 0;
  int mismatches = 0;

  always #1 clk = ~clk;

  egb_tracker dut (
      .clk(clk),
      .rst_n(rst_n),
      .eng_trk_valid(eng_trk_valid),
      .eng_trk_sample(eng_trk_sample),
      .eng_snap(eng_snap),
      .trk_eng_gain(trk_eng_gain),
      .trk_eng_ready(trk_eng_ready),
      .trk_regs_gain(trk_regs_gain)
  );

  task automatic wait_ready();
    int waited = 0;
    while (trk_eng_ready !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > READY_TIMEOUT) begin
        $error("ready stuck low");
        $finish;
      end
    end
  endtask

  // case inequality throughout, so an unknown gain is a mismatch
  task automatic check_reset_state(string when);
    if (trk_eng_ready !== 1'b1 || trk_eng_gain.gain !== GAIN_ONE ||
        trk_eng_gain.init_line !== '1 || trk_eng_gain.fresh_line !== '1 ||
        trk_regs_gain !== GAIN_ONE) begin
      mismatches++;
      $error("%s reset %0d: ready %b gain %h init line %0d fresh line %0d", when, resets,
             trk_eng_ready, trk_eng_gain.gain, trk_eng_gain.init_line, trk_eng_gain.fresh_line);
    end
  endtask

  task automatic pulse_reset();
    wait_ready();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    check_reset_state("during");
    rst_n = 1'b1;
    @(negedge clk);
    check_reset_state("after");
    repeat (IDLE_CYCLES) @(negedge clk);
  endtask

  task automatic send_sample();
    egb_track_sample_t sample;
    if (fields[0] != 0) begin
      wait_ready();
    end
    sample = '0;
    sample.sof = fields[0][0];
    sample.eof = fields[1][0];
    sample.cut = fields[2][0];
    sample.stable = fields[3][0];
    sample.parity = fields[4][0];
    sample.line = COORD_W'(fields[5]);
    sample.luma = PIX_W'(fields[6]);
    sample.mu0 = PIX_W'(fields[7]);
    eng_trk_valid = 1'b1;
    eng_trk_sample = sample;
    @(negedge clk);
    eng_trk_valid = 1'b0;
    repeat (fields[8]) @(negedge clk);
  endtask

  task automatic check_gain();
    @(negedge clk);
    wait_ready();
    frames_checked++;
    if (trk_eng_gain.gain !== GAIN_W'(fields[0]) || trk_eng_gain.init_line !== COORD_W'(fields[1]) ||
        trk_eng_gain.fresh_line !== COORD_W'(fields[2]) || trk_regs_gain !== GAIN_W'(fields[0])) begin
      mismatches++;
      $error("frame %0d after %0d resets: gain %h init line %0d fresh line %0d, expected %h %0d %0d",
             frames_checked, resets, trk_eng_gain.gain, trk_eng_gain.init_line,
             trk_eng_gain.fresh_line, fields[0], fields[1], fields[2]);
    end
  endtask

  initial begin
    stim_file = $fopen(STIM_PATH, "r");
    if (stim_file == 0) begin
      $error("cannot open %s", STIM_PATH);
      $finish;
    end

    repeat (RESET_CYCLES) @(negedge clk);
    check_reset_state("during");
    rst_n = 1'b1;
    @(negedge clk);
    check_reset_state("after");
    repeat (IDLE_CYCLES) @(negedge clk);

    forever begin
      if ($fscanf(stim_file, "%d", kind) != 1) begin
        $error("stimulus ends without a final record");
        break;
      end
      if (kind == 3) begin
        void'($fscanf(stim_file, "%d %d", fields[0], fields[1]));
        if (frames_checked != fields[0] || resets != fields[1]) begin
          $error("%0d frames and %0d resets run, %0d and %0d listed", frames_checked, resets,
                 fields[0], fields[1]);
        end
        break;
      end
      if (kind == 0) begin
        void'($fscanf(
            stim_file,
            "%d %d %d %d %d %d",
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5]
        ));
        snap = '0;
        snap.cfg.track_en = fields[1][0];
        snap.cfg.track_majority = 8'(fields[2]);
        snap.cfg.track_dead = GAIN_W'(fields[3]);
        snap.cfg.track_clamp_lo = GAIN_W'(fields[4]);
        snap.cfg.track_clamp_hi = GAIN_W'(fields[5]);
        eng_snap[fields[0][0]] = snap;
      end else if (kind == 1) begin
        void'($fscanf(
            stim_file,
            "%d %d %d %d %d %d %d %d %d",
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8]
        ));
        send_sample();
      end else if (kind == 2) begin
        void'($fscanf(stim_file, "%d %d %d", fields[0], fields[1], fields[2]));
        check_gain();
      end else if (kind == 4) begin
        resets++;
        pulse_reset();
      end else begin
        $error("unknown stimulus record %0d", kind);
        break;
      end
    end

    $display("tracker reset: %0d frames checked after %0d resets, %0d mismatches", frames_checked,
             resets, mismatches);
    $finish;
  end

endmodule

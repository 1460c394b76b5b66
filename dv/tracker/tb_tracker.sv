module tb;
  import egb_pkg::*;

  localparam string STIM_PATH = "build/tracker/stim.txt";
  localparam int unsigned READY_TIMEOUT = 1000;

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
  int mismatches = 0;
  int gains_applied = 0;
  int init_lines = 0;
  int fresh_lines = 0;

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
    while (!trk_eng_ready) begin
      @(negedge clk);
      waited++;
      if (waited > READY_TIMEOUT) begin
        $error("ready stuck low");
        $finish;
      end
    end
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
    if (trk_eng_gain.gain != GAIN_W'(fields[0]) ||
        trk_eng_gain.init_line != COORD_W'(fields[1]) ||
        trk_eng_gain.fresh_line != COORD_W'(fields[2]) ||
        trk_regs_gain != GAIN_W'(fields[0])) begin
      mismatches++;
      $error("frame %0d: gain %h init line %0d fresh line %0d, expected %h %0d %0d",
             frames_checked, trk_eng_gain.gain, trk_eng_gain.init_line,
             trk_eng_gain.fresh_line, fields[0], fields[1], fields[2]);
    end
    if (trk_eng_gain.gain != GAIN_ONE) gains_applied++;
    if (trk_eng_gain.init_line != '1) init_lines++;
    if (trk_eng_gain.fresh_line < trk_eng_gain.init_line) fresh_lines++;
    if (frames_checked <= 18) begin
      $display("frame %0d: gain %h init_line %0d fresh_line %0d", frames_checked,
               trk_eng_gain.gain, trk_eng_gain.init_line, trk_eng_gain.fresh_line);
    end
  endtask

  initial begin
    stim_file = $fopen(STIM_PATH, "r");
    if (stim_file == 0) begin
      $error("cannot open %s", STIM_PATH);
      $finish;
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (!trk_eng_ready || trk_eng_gain.gain != GAIN_ONE || trk_eng_gain.init_line != '1 ||
        trk_eng_gain.fresh_line != '1) begin
      $error("reset state");
    end

    forever begin
      if ($fscanf(stim_file, "%d", kind) != 1) begin
        $error("stimulus ends without a final record");
        break;
      end
      if (kind == 3) break;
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
      end else begin
        $error("unknown stimulus record %0d", kind);
        break;
      end
    end

    $display("tracker: %0d frames checked, %0d mismatches, %0d gains applied, %0d init lines, %0d fresh lines",
             frames_checked, mismatches, gains_applied, init_lines, fresh_lines);
    if (frames_checked < 400) $error("too few frames checked");
    if (fresh_lines == 0) $error("no frame left fresh lines below its init line");
    $finish;
  end

endmodule

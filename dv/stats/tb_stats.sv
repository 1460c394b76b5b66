`timescale 1ns / 1ps

module tb_stats;
  import egb_pkg::*;

  localparam int Frames = 40;
  localparam int WordBytes = 16;
  localparam int WatchdogCycles = 5_000_000;
  localparam int ResponseLatency = 1000;
  localparam int OutstandingLimit = 32;

  typedef struct {
    longint addr;
    int len;
    logic [127:0] data[$];
  } burst_t;

  typedef struct {
    bit cut;
    int pixels;
    int width;
    int height;
    int parity;
    logic [1:0] cls[$];
  } frame_t;

  // dut
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic morph_stats_valid = 1'b0;
  logic stats_morph_ready;
  egb_mask_pix_t morph_stats_pix = '0;
  egb_snap_t [1:0] eng_snap = '0;
  logic m_axi_mask_awvalid;
  logic m_axi_mask_awready = 1'b0;
  logic [MASK_ID_W-1:0] m_axi_mask_awid;
  logic [MASK_ADDR_W-1:0] m_axi_mask_awaddr;
  logic [7:0] m_axi_mask_awlen;
  logic [2:0] m_axi_mask_awsize;
  logic [1:0] m_axi_mask_awburst;
  logic m_axi_mask_awlock;
  logic [3:0] m_axi_mask_awcache;
  logic [2:0] m_axi_mask_awprot;
  logic [3:0] m_axi_mask_awqos;
  logic m_axi_mask_wvalid;
  logic m_axi_mask_wready = 1'b0;
  logic [MASK_DATA_W-1:0] m_axi_mask_wdata;
  logic [MASK_DATA_W/8-1:0] m_axi_mask_wstrb;
  logic m_axi_mask_wlast;
  logic m_axi_mask_bvalid = 1'b0;
  logic m_axi_mask_bready;
  logic [MASK_ID_W-1:0] m_axi_mask_bid = '0;
  logic [1:0] m_axi_mask_bresp = '0;
  logic stats_regs_zone_valid;
  logic [ZONES-1:0][31:0] stats_regs_zone_count;
  logic [31:0] stats_regs_zone_frame;
  logic stats_regs_mask_error;
  logic stats_gate_start;
  logic wb_stats_closed = 1'b0;
  logic stats_fc_closed;

  egb_stats dut (.*);

  always #1 clk = !clk;

  // expectations
  burst_t expected[$];
  int expected_zone[$][ZONES];
  int bursts_through[$];
  int bursts_total = 0;
  int failures = 0;

  // run state
  int mode = 0;
  int error_rate = 0;
  int bursts_acked = 0;
  int errors_sent = 0;
  int errors_seen = 0;
  int closed_seen = 0;
  int starts_seen = 0;
  int zone_seen = 0;
  int wb_pending = 0;
  int ready_low_cycles = 0;
  int wait_allowance = 0;
  int outstanding = 0;
  int outstanding_max = 0;

  function automatic void fail(string text);
    failures++;
    if (failures <= 10) $error("%s", text);
  endfunction

  // reference model: words of a segment cut into bursts as the specification says
  function automatic void add_segment(longint addr, logic [127:0] words[$]);
    burst_t b;
    b.addr = addr;
    b.len  = 0;
    for (int i = 0; i < words.size(); i++) begin
      longint word_addr = addr + WordBytes * i;
      b.data.push_back(words[i]);
      b.len = b.data.size();
      if (b.len == 16 || ((word_addr + WordBytes) % 4096) == 0 || i == words.size() - 1) begin
        expected.push_back(b);
        bursts_total++;
        b.data.delete();
        b.addr = word_addr + WordBytes;
      end
    end
  endfunction

  function automatic void model_frame(frame_t f, egb_cfg_t cfg);
    longint mask_base = f.parity ? cfg.mask_base1 : cfg.mask_base0;
    longint tile_base = f.parity ? cfg.tile_base1 : cfg.tile_base0;
    int stride = cfg.mask_stride;
    int cols = (f.width + 63) / 64;
    int tiles[64];
    int zone[ZONES];
    int line_words;
    bit row_open = 0;
    logic [127:0] words[$];
    int last_line;
    int last_x;

    foreach (tiles[c]) tiles[c] = 0;
    foreach (zone[n]) zone[n] = 0;
    for (int p = 0; p < f.pixels; p++) begin
      int x = p % f.width;
      int y = p / f.width;
      if (x == 0) words.delete();
      if (x % 64 == 0) words.push_back('0);
      words[x/64][2*(x%64)+:2] = f.cls[p];
      row_open = 1;
      if (f.cls[p] == 2'd1) begin
        tiles[x/64]++;
        for (int n = 0; n < ZONES; n++) begin
          if (cfg.zone[n].enable && x >= cfg.zone[n].x0 && x <= cfg.zone[n].x1 &&
              y >= cfg.zone[n].y0 && y <= cfg.zone[n].y1) begin
            zone[n]++;
          end
        end
      end
      last_line = y;
      last_x = x;
      if (x == f.width - 1) begin
        add_segment(mask_base + longint'(y) * stride, words);
        if (y % 64 == 63 || y == f.height - 1) begin
          logic [127:0] row[$];
          for (int w = 0; w < 8; w++) begin
            logic [127:0] word = '0;
            for (int e = 0; e < 8; e++) word[16*e+:16] = tiles[8*w+e];
            row.push_back(word);
          end
          add_segment(tile_base + 128 * (y / 64), row);
          foreach (tiles[c]) tiles[c] = 0;
          row_open = 0;
        end
      end
    end
    if (f.cut) begin
      if (f.pixels > 0 && last_x != f.width - 1) begin
        add_segment(mask_base + longint'(last_line) * stride, words);
      end
      if (row_open) begin
        logic [127:0] row[$];
        for (int w = 0; w < 8; w++) begin
          logic [127:0] word = '0;
          for (int e = 0; e < 8; e++) word[16*e+:16] = tiles[8*w+e];
          row.push_back(word);
        end
        add_segment(tile_base + 128 * (last_line / 64), row);
      end
    end else begin
      expected_zone.push_back(zone);
    end
    bursts_through.push_back(bursts_total);
    if (cols > 60) fail("width beyond the tile table");
  endfunction

  // random frame settings
  function automatic egb_cfg_t random_cfg(int width, int height);
    egb_cfg_t cfg = '0;
    int words = (width + 63) / 64;
    cfg.width = COORD_W'(width);
    cfg.height = COORD_W'(height);
    // bases close below a 4 KB page end, so lines and tile rows straddle it
    cfg.mask_base0 = 40'h10_0000_0000 +
        40'($urandom_range(0, 7) * 4096 - 16 * $urandom_range(0, 40));
    cfg.mask_base1 = 40'h20_0000_0000 +
        40'($urandom_range(0, 7) * 4096 + 16 * $urandom_range(0, 300));
    cfg.tile_base0 = 40'h30_0000_0000 + 40'(4096 - 16 * $urandom_range(0, 20));
    cfg.tile_base1 = 40'hF0_0000_0000 + 40'(16 * $urandom_range(0, 300));
    cfg.mask_stride = 16'(16 * (words + $urandom_range(0, 3)));
    for (int n = 0; n < ZONES; n++) begin
      int a = $urandom_range(0, width + 8);
      int b = $urandom_range(0, width + 8);
      int c = $urandom_range(0, height + 8);
      int d = $urandom_range(0, height + 8);
      cfg.zone[n].enable = ($urandom_range(0, 3) != 0);
      cfg.zone[n].x0 = COORD_W'(($urandom_range(0, 7) == 0) ? b : (a < b ? a : b));
      cfg.zone[n].x1 = COORD_W'(a < b ? b : a);
      cfg.zone[n].y0 = COORD_W'(c < d ? c : d);
      cfg.zone[n].y1 = COORD_W'(c < d ? d : c);
    end
    return cfg;
  endfunction

  // mask source
  task automatic send_frames();
    for (int f = 0; f < Frames; f++) begin
      frame_t fr;
      egb_cfg_t cfg;
      int fg_percent = $urandom_range(0, 100);
      int gap_percent = (mode == 1) ? 0 : $urandom_range(0, 30);
      int total;
      if (f % 5 == 0) begin
        fr.width  = 2 * $urandom_range(32, 160);
        fr.height = $urandom_range(32, 140);
      end else begin
        fr.width  = 2 * $urandom_range(32, 100);
        fr.height = $urandom_range(32, 70);
      end
      if (f == 3) fr.width = 3840;
      if (f == 3) fr.height = 32;
      if (mode == 3) fr.width = 64;
      total = fr.width * fr.height;
      fr.cut = ($urandom_range(0, 3) == 0) && (mode != 3);
      fr.pixels = fr.cut ? $urandom_range(1, total - 1) : total;
      case (fr.cut ? $urandom_range(
          0, 4
      ) : 0)
        1: fr.pixels = fr.pixels - fr.pixels % fr.width + fr.width;
        2: fr.pixels = fr.pixels - fr.pixels % fr.width + 64 * $urandom_range(1, fr.width / 64);
        3: fr.pixels = 0;
        default: ;
      endcase
      if (fr.cut && fr.pixels >= total) fr.pixels = total - 1;
      fr.parity = f % 2;
      for (int p = 0; p < fr.pixels; p++) begin
        int roll = $urandom_range(0, 99);
        fr.cls.push_back((roll < fg_percent) ? 2'd1 : (roll > 96 ? 2'd2 : 2'd0));
      end
      cfg = random_cfg(fr.width, fr.height);
      wait_allowance += 9 + (fr.height + 63) / 64;
      eng_snap[fr.parity].cfg = cfg;
      eng_snap[fr.parity].seq = FRAME_SEQ_W'(f);
      model_frame(fr, cfg);

      for (int p = 0; p <= fr.pixels; p++) begin
        egb_mask_pix_t pix = '0;
        if (p == fr.pixels && !fr.cut) break;
        while ($urandom_range(
            0, 99
        ) < gap_percent) begin
          morph_stats_valid = 1'b0;
          @(negedge clk);
        end
        pix.parity = 1'(fr.parity);
        if (p == fr.pixels) begin
          pix.cut = 1'b1;
        end else begin
          pix.x = COORD_W'(p % fr.width);
          pix.line = COORD_W'(p / fr.width);
          pix.sof = (p == 0);
          pix.eol = (p % fr.width == fr.width - 1);
          pix.eof = (p == total - 1);
          pix.cls = fr.cls[p];
        end
        // inputs change at the falling edge, and ready settles before the rising one
        morph_stats_valid = 1'b1;
        morph_stats_pix   = pix;
        forever begin
          bit taken;
          #0.1 taken = stats_morph_ready;
          @(negedge clk);
          if (taken) break;
        end
      end
      morph_stats_valid = 1'b0;
      wb_pending++;
    end
  endtask

  // writeback closures, one per frame at random times
  always @(posedge clk) begin
    wb_stats_closed <= 1'b0;
    if (wb_pending > 0 && $urandom_range(0, 99) < 5) begin
      wb_stats_closed <= 1'b1;
      wb_pending--;
    end
  end

  // mask port subordinate
  burst_t w_queue[$];
  int b_queue[$];
  int b_delay = 0;

  always @(posedge clk) begin
    if (mode == 2 && ($time / 2) % 6000 < 3000) begin
      m_axi_mask_awready <= 1'b0;
      m_axi_mask_wready  <= 1'b0;
    end else begin
      m_axi_mask_awready <= (mode == 1) || (mode == 3) || ($urandom_range(0, 99) < 70);
      m_axi_mask_wready  <= (mode == 1) || (mode == 3) || ($urandom_range(0, 99) < 70);
    end
    if (!stats_morph_ready && morph_stats_valid) ready_low_cycles++;
  end

  always @(posedge clk) begin
    if (rst_n && m_axi_mask_awvalid && m_axi_mask_awready) begin
      burst_t want;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected burst at %h", m_axi_mask_awaddr));
      end else begin
        want = expected.pop_front();
        if (longint'(m_axi_mask_awaddr) != want.addr || int'(m_axi_mask_awlen) != want.len - 1) begin
          fail($sformatf(
               "burst %h len %0d, expected %h len %0d",
               m_axi_mask_awaddr,
               m_axi_mask_awlen + 1,
               want.addr,
               want.len
               ));
        end
        w_queue.push_back(want);
      end
    end
    if (rst_n && m_axi_mask_wvalid && m_axi_mask_wready) begin
      if (w_queue.size() == 0) begin
        fail("W beat without a burst");
      end else begin
        logic [127:0] word = w_queue[0].data.pop_front();
        if (m_axi_mask_wdata !== word) begin
          fail($sformatf(
               "data at burst %h: %h, expected %h", w_queue[0].addr, m_axi_mask_wdata, word));
        end
        if (m_axi_mask_wlast != (w_queue[0].data.size() == 0)) fail("wlast");
        if (w_queue[0].data.size() == 0) begin
          void'(w_queue.pop_front());
          // mode 3 queues the clock of the response rather than a delay after the previous one
          b_queue.push_back((mode == 3) ? int'($time / 2) + ResponseLatency : $urandom_range(0, 40));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (m_axi_mask_bvalid && m_axi_mask_bready) begin
      m_axi_mask_bvalid <= 1'b0;
      bursts_acked++;
    end
    if ((!m_axi_mask_bvalid || m_axi_mask_bready) && b_queue.size() > 0) begin
      if ((mode == 3) ? (int'($time / 2) >= b_queue[0]) : (b_delay >= b_queue[0])) begin
        void'(b_queue.pop_front());
        b_delay = 0;
        m_axi_mask_bvalid <= 1'b1;
        m_axi_mask_bresp  <= 2'b00;
        if ($urandom_range(0, 99) < error_rate) begin
          m_axi_mask_bresp <= $urandom_range(0, 1) ? 2'b10 : 2'b11;
          errors_sent++;
        end
      end else begin
        b_delay++;
      end
    end
  end

  // bursts between AW and B
  always @(posedge clk) begin
    if (rst_n) begin
      outstanding = outstanding + int'(m_axi_mask_awvalid && m_axi_mask_awready) -
          int'(m_axi_mask_bvalid && m_axi_mask_bready);
      if (outstanding > outstanding_max) outstanding_max = outstanding;
    end
  end

  // results
  always @(posedge clk) begin
    if (stats_regs_mask_error) errors_seen++;
    if (stats_gate_start) starts_seen++;
    if (stats_regs_zone_valid) begin
      zone_seen++;
      if (stats_regs_zone_frame != 32'(zone_seen)) begin
        fail($sformatf("zone frame %0d, expected %0d", stats_regs_zone_frame, zone_seen));
      end
      if (expected_zone.size() == 0) begin
        fail("zone counts without a complete frame");
      end else begin
        int want[ZONES] = expected_zone.pop_front();
        for (int n = 0; n < ZONES; n++) begin
          if (stats_regs_zone_count[n] != 32'(want[n])) begin
            fail($sformatf("zone %0d count %0d, expected %0d", n, stats_regs_zone_count[n], want[n]
                 ));
          end
        end
      end
    end
    if (stats_fc_closed) begin
      if (closed_seen >= bursts_through.size()) begin
        fail("frame closed before it was sent");
      end else if (bursts_acked < bursts_through[closed_seen]) begin
        fail($sformatf(
             "frame %0d closed with %0d of %0d bursts acknowledged",
             closed_seen,
             bursts_acked,
             bursts_through[closed_seen]
             ));
      end
      closed_seen++;
    end
  end

  initial begin
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("errors=%d", error_rate)) error_rate = 0;
    repeat (4) @(posedge clk);
    if (m_axi_mask_awvalid || m_axi_mask_wvalid || m_axi_mask_bready)
      fail("mask port active in reset");
    rst_n <= 1'b1;
    @(negedge clk);
    send_frames();
    fork
      begin
        wait (closed_seen == Frames && expected.size() == 0 && b_queue.size() == 0);
      end
      begin
        repeat (2000000) @(posedge clk);
        fail("timeout");
      end
    join_any
    repeat (100) @(posedge clk);
    if (closed_seen != Frames) fail($sformatf("%0d of %0d frames closed", closed_seen, Frames));
    if (expected.size() != 0) fail($sformatf("%0d bursts never written", expected.size()));
    if (expected_zone.size() != 0) fail("zone counts missing");
    if (starts_seen != Frames)
      fail($sformatf("%0d frame starts for %0d frames", starts_seen, Frames));
    if (errors_seen != errors_sent) begin
      fail($sformatf("%0d write errors reported, %0d sent", errors_seen, errors_sent));
    end
    if (mode == 2 && ready_low_cycles == 0) fail("the stall never reached the input");
    if (outstanding_max > OutstandingLimit) begin
      fail($sformatf("%0d bursts outstanding, at most %0d allowed", outstanding_max, OutstandingLimit));
    end
    if (mode == 3 && outstanding_max <= 8) begin
      fail($sformatf("at most %0d bursts outstanding, the case needs more than 8", outstanding_max));
    end
    if (mode == 3 && ready_low_cycles > wait_allowance) begin
      fail($sformatf("input held for %0d clocks, the waits allow %0d", ready_low_cycles, wait_allowance));
    end
    $display(
        "stats mode %0d: %0d frames, %0d bursts, %0d zone banks, %0d errors, %0d stalled beats",
        mode, closed_seen, bursts_acked, zone_seen, errors_seen, ready_low_cycles);
    $display("stats mode %0d: at most %0d bursts outstanding", mode, outstanding_max);
    if (failures == 0) $display("PASS");
    else $fatal(1, "FAIL: %0d failures", failures);
    $finish;
  end

  // cycle watchdog
  // This ends a run whose source waits for ready forever, which the wait for the
  // closures cannot do because it starts only once every frame is sent. It is the
  // last process so that the others keep their random seeds.
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: run not finished after %0d cycles, %0d failures", WatchdogCycles,
           failures);
  end

endmodule

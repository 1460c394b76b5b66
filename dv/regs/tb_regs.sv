`timescale 1ns / 1ps

module tb_regs;
  import egb_pkg::*;

  typedef enum int {
    ACC_RW,
    ACC_RO,
    ACC_W1C,
    ACC_WS,
    ACC_WC
  } access_e;

  typedef struct {
    logic [11:0] offset;
    string register;
    string field;
    int msb;
    int lsb;
    access_e access;
    logic [31:0] reset;
    bit shadowed;
    bit hdr;
    string cfg;
  } field_t;

  typedef struct {
    int index;
    string register;
    string field;
    bit at_commit;
    int ref0;
    int ref1;
  } limit_t;

  typedef struct {
    int bit_index;
    string name;
    bit has_counter;
    logic [11:0] counter;
  } event_t;

  `include "spec_regs.svh"

  localparam int CounterMax = 16'hFFFF;

  // dut
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] apb_paddr = '0;
  logic [APB_DATA_W-1:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = '0;
  logic [2:0] apb_pprot = '0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic fc_regs_commit = 1'b0;
  egb_cfg_t regs_cfg;
  egb_hdr_cfg_t regs_hdr_cfg;
  logic regs_hold;
  logic [EVENTS_W-1:0] events_bits = '0;
  egb_events_t regs_events;
  logic [GAIN_W-1:0] trk_regs_gain = GAIN_ONE;
  logic stats_regs_zone_valid = 1'b0;
  logic [ZONES-1:0][31:0] stats_regs_zone_count = '0;
  logic [31:0] stats_regs_zone_frame = '0;
  logic irq;

  assign regs_events = egb_events_t'(events_bits);

  always #5 clk = ~clk;

  egb_regs dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .fc_regs_commit(fc_regs_commit),
      .regs_cfg(regs_cfg),
      .regs_hdr_cfg(regs_hdr_cfg),
      .regs_hold(regs_hold),
      .regs_events(regs_events),
      .trk_regs_gain(trk_regs_gain),
      .stats_regs_zone_valid(stats_regs_zone_valid),
      .stats_regs_zone_count(stats_regs_zone_count),
      .stats_regs_zone_frame(stats_regs_zone_frame),
      .irq(irq)
  );

  // specification tables
  field_t fields[$];
  event_t events[$];
  limit_t limits[$];
  bit mapped[1024];

  // reference model
  logic [31:0] value[FIELD_COUNT];
  logic [31:0] active[FIELD_COUNT];
  logic [31:0] frame_count;
  logic [31:0] done_count;
  logic [31:0] hdr_frame_count;
  logic irq_expected;
  int index_hold;
  int index_status;
  int index_enable;
  int index_frame_count;
  int index_done_count;
  int index_hdr_frame_count;
  int index_gain;
  int counter_index[EVENTS_W];

  int checks = 0;
  int errors = 0;
  string test_name = "";

  // transfer monitor state
  int access_cycles = 0;
  int expected_waits = 1;
  logic [31:0] read_expected;
  bit read_mapped;
  logic [31:0] last_rdata;
  logic last_slverr;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR [%s] t=%0t %s", test_name, $time, text);
  endfunction

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) fail(text);
  endfunction

  function automatic logic [31:0] ones(int width);
    return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
  endfunction

  function automatic int find_field(string register, string field);
    foreach (fields[i]) begin
      if (fields[i].register == register && fields[i].field == field) return i;
    end
    $fatal(1, "field %s.%s missing from the specification table", register, field);
    return -1;
  endfunction

  // reset values of the model
  function automatic void model_reset();
    foreach (fields[i]) begin
      value[i]  = fields[i].reset;
      active[i] = fields[i].reset;
    end
    frame_count  = '0;
    done_count   = '0;
    hdr_frame_count = '0;
    irq_expected = 1'b0;
  endfunction

  function automatic logic [31:0] field_now(int i);
    if (i == index_frame_count) return frame_count;
    if (i == index_done_count) return done_count;
    if (i == index_hdr_frame_count) return hdr_frame_count;
    if (i == index_gain) return 32'(trk_regs_gain);
    return value[i];
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] address, output bit is_mapped);
    logic [31:0] data = '0;
    is_mapped = 1'b0;
    foreach (fields[i]) begin
      if (fields[i].offset == {address[11:2], 2'b00}) begin
        is_mapped = 1'b1;
        data |= (field_now(i) & ones(fields[i].msb - fields[i].lsb + 1)) << fields[i].lsb;
      end
    end
    return data;
  endfunction

  // register update for one completed write
  function automatic void model_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    logic [31:0] byte_mask;
    byte_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    foreach (fields[i]) begin
      logic [31:0] field_mask;
      logic [31:0] written;
      logic [31:0] merged;
      logic [31:0] limited[FIELD_COUNT];
      int width;
      if (fields[i].offset != {address[11:2], 2'b00}) continue;
      width = fields[i].msb - fields[i].lsb + 1;
      field_mask = ones(width) << fields[i].lsb;
      written = ((data & byte_mask & field_mask) >> fields[i].lsb) & ones(width);
      case (fields[i].access)
        ACC_RW: begin
          merged = (value[i] << fields[i].lsb) & ~byte_mask;
          merged = (merged | (data & byte_mask)) & field_mask;
          limited = value;
          limited[i] = merged >> fields[i].lsb;
          write_limits(i, limited);
          value[i] = limited[i];
        end
        ACC_WS:  value[i] = value[i] | written;
        ACC_W1C: value[i] = value[i] & ~written;
        ACC_WC:  value[i] = '0;
        default: ;
      endcase
    end
  endfunction

  // one clock of the register file as the specification describes it
  function automatic void model_cycle(bit write_done, logic [11:0] address, logic [31:0] data,
                                      logic [3:0] strobe, bit commit, logic [EVENTS_W-1:0] pulses);
    logic [31:0] previous[FIELD_COUNT];
    logic [31:0] limited[FIELD_COUNT];
    logic [31:0] status_before;
    logic [31:0] enable_before;
    bit held;
    previous = value;
    limited = value;
    commit_limits(limited);
    status_before = value[index_status];
    enable_before = value[index_enable];
    held = value[index_hold][0];

    if (write_done) model_write(address, data, strobe);

    if (commit) begin
      foreach (fields[i]) begin
        if (!fields[i].shadowed) continue;
        if (fields[i].access == ACC_WS) begin
          active[i] = held ? '0 : previous[i];
          if (!held && previous[i] != 0) value[i] = value[i] & ~previous[i];
        end else if (!held) begin
          active[i] = limited[i];
        end
      end
      if (!held) frame_count = frame_count + 1;
    end

    // the hdr commit, held by HOLD as it stood before this cycle's write
    if (pulses[EV_HDR_START] && !held) hdr_frame_count = hdr_frame_count + 1;

    value[index_status] = value[index_status] | 32'(pulses);
    if (pulses[EV_FRAME_DONE]) done_count = done_count + 1;
    for (int e = 0; e < EVENTS_W; e++) begin
      int c = counter_index[e];
      if (c < 0 || !pulses[e]) continue;
      if (write_done && fields[c].offset == {address[11:2], 2'b00}) value[c] = 1;
      else if (value[c] < CounterMax) value[c] = value[c] + 1;
    end

    irq_expected = |(status_before & enable_before);
  endfunction

  // compare every committed field with the active copy, and the merge settings
  // with the shadow copy after the limits of the hdr commit
  function automatic void check_cfg();
    logic [31:0] limited[FIELD_COUNT];
    limited = value;
    commit_limits(limited);
    foreach (fields[i]) begin
      logic [31:0] seen;
      int width;
      if (!fields[i].hdr) continue;
      width = fields[i].msb - fields[i].lsb + 1;
      seen  = hdr_value(regs_hdr_cfg, i) & ones(width);
      check(seen === (limited[i] & ones(width)), $sformatf(
            "regs_hdr_cfg %s (%s.%s) is %h, expected %h",
            fields[i].cfg,
            fields[i].register,
            fields[i].field,
            seen,
            limited[i] & ones(width)
            ));
    end
    check(regs_hold === value[index_hold][0], $sformatf(
          "regs_hold is %b, expected %b", regs_hold, value[index_hold][0]));
    foreach (fields[i]) begin
      logic [31:0] seen;
      int width;
      if (fields[i].cfg == "" || fields[i].hdr) continue;
      width = fields[i].msb - fields[i].lsb + 1;
      seen  = cfg_value(regs_cfg, i) & ones(width);
      check(seen === (active[i] & ones(width)), $sformatf(
            "regs_cfg %s (%s.%s) is %h, expected %h",
            fields[i].cfg,
            fields[i].register,
            fields[i].field,
            seen,
            active[i]
            ));
    end
    check(
        regs_cfg.model_base[5:0] == '0 && regs_cfg.mask_base0[3:0] == '0 &&
              regs_cfg.mask_base1[3:0] == '0 && regs_cfg.tile_base0[3:0] == '0 &&
              regs_cfg.tile_base1[3:0] == '0 && regs_cfg.mask_stride[3:0] == '0,
        "regs_cfg low address bits not zero");
  endfunction

  // monitor, once per cycle after the inputs have settled
  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (!rst_n) begin
        model_reset();
        access_cycles = 0;
        check(apb_pready === 1'b0 || !apb_psel, "pready high during reset");
        check(irq === 1'b0, "irq high during reset");
        continue;
      end

      check(irq === irq_expected, $sformatf("irq is %b, expected %b", irq, irq_expected));
      check_cfg();

      if (apb_psel && apb_penable) begin
        if (access_cycles == 0) read_expected = model_read(apb_paddr, read_mapped);
        access_cycles++;
        if (apb_pready) begin
          check(access_cycles == expected_waits + 1, $sformatf(
                "transfer at %h took %0d wait states, expected %0d",
                apb_paddr,
                access_cycles - 1,
                expected_waits
                ));
          check(apb_pslverr === !read_mapped, $sformatf(
                "pslverr %b at %h, mapped %b", apb_pslverr, apb_paddr, read_mapped));
          if (!apb_pwrite) begin
            check(apb_prdata === (read_mapped ? read_expected : 32'h0), $sformatf(
                  "read %h returned %h, expected %h", apb_paddr, apb_prdata, read_expected));
          end
          last_rdata = apb_prdata;
          last_slverr = apb_pslverr;
          access_cycles = 0;
        end else if (access_cycles > 4) begin
          fail($sformatf("transfer at %h never completes", apb_paddr));
          access_cycles = 0;
        end
      end

      model_cycle(apb_psel && apb_penable && apb_pwrite && apb_pready, apb_paddr, apb_pwdata,
                  apb_pstrb, fc_regs_commit, events_bits);
    end
  end

  // drivers, all at the falling edge
  task automatic apb_transfer(bit write, logic [11:0] address, logic [31:0] data,
                              logic [3:0] strobe);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = address;
    apb_pwdata = write ? data : $urandom;
    apb_pstrb = write ? strobe : 4'h0;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
      if (!rst_n) break;
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF);
    apb_transfer(1'b1, address, data, strobe);
  endtask

  task automatic apb_read(logic [11:0] address);
    apb_transfer(1'b0, address, '0, 4'h0);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic pulse_commit();
    @(negedge clk);
    fc_regs_commit = 1'b1;
    events_bits[EV_FRAME_START] = 1'b1;
    @(negedge clk);
    fc_regs_commit = 1'b0;
    events_bits[EV_FRAME_START] = 1'b0;
  endtask

  task automatic pulse_events(logic [EVENTS_W-1:0] pulses);
    @(negedge clk);
    events_bits = pulses;
    @(negedge clk);
    events_bits = '0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    fc_regs_commit = 1'b0;
    events_bits = '0;
    idle(3);
    rst_n = 1'b1;
  endtask

  task automatic read_all();
    bit seen[1024];
    foreach (fields[i]) begin
      int word = int'(fields[i].offset >> 2);
      if (seen[word]) continue;
      seen[word] = 1'b1;
      apb_read(fields[i].offset);
    end
  endtask

  function automatic bit writable(int i);
    return fields[i].access inside {ACC_RW, ACC_WS};
  endfunction

  // tests
  task automatic test_reset_values();
    test_name = "reset values";
    apply_reset();
    idle(2);
    read_all();
  endtask

  task automatic test_first_cycle();
    test_name = "first cycle after reset";
    @(negedge clk);
    rst_n = 1'b0;
    idle(2);
    // setup driven in the cycle in which reset is released
    rst_n = 1'b1;
    apb_psel = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h048;
    apb_pwdata = 32'h0012_0345;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_read(12'h048);

    // setup cycle during reset, so two wait states
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 12'h000;
    idle(2);
    rst_n = 1'b1;
    apb_penable = 1'b1;
    expected_waits = 2;
    #1;
    while (!apb_pready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    expected_waits = 1;
    read_all();
  endtask

  task automatic test_masks();
    bit done[1024];
    test_name = "access masks";
    apply_reset();
    foreach (fields[i]) begin
      int word = int'(fields[i].offset >> 2);
      if (done[word]) continue;
      done[word] = 1'b1;
      apb_write(fields[i].offset, 32'hFFFF_FFFF);
      apb_read(fields[i].offset);
      apb_write(fields[i].offset, 32'h0000_0000);
      apb_read(fields[i].offset);
      for (int lane = 0; lane < 4; lane++) begin
        apb_write(fields[i].offset, 32'hA5C3_5A3C, 4'(1 << lane));
        apb_read(fields[i].offset);
      end
      apb_write(fields[i].offset | 12'h003, 32'h1234_5678, 4'b0101);
      apb_read(fields[i].offset | 12'h002);
    end
    read_all();

    // width and height clamps
    begin
      apb_write(12'h040, 32'h0001_0003, 4'hF);
      apb_read(12'h040);
      apb_write(12'h040, 32'h0FFF_0F01, 4'hF);
      apb_read(12'h040);
      apb_write(12'h040, 32'h0000_0081, 4'h1);
      apb_read(12'h040);
      apb_write(12'h040, 32'h0000_0F41, 4'h3);
      apb_read(12'h040);
      apb_write(12'h040, 32'h0435_0000, 4'hC);
      apb_read(12'h040);
    end
    apply_reset();
  endtask

  task automatic write_random_shadow();
    bit done[1024];
    foreach (fields[i]) begin
      int word = int'(fields[i].offset >> 2);
      if (done[word] || !(fields[i].shadowed || fields[i].hdr)) continue;
      done[word] = 1'b1;
      apb_write(fields[i].offset, $urandom, 4'(1 + $urandom_range(0, 14)));
    end
  endtask

  task automatic test_commit();
    test_name = "commit";
    apply_reset();
    for (int round = 0; round < 3; round++) begin
      write_random_shadow();
      idle(3);
      pulse_commit();
      idle(2);
      apb_read(12'h00C);
    end

    // write completing in the commit cycle, data and command bit
    test_name = "write in commit cycle";
    for (int kind = 0; kind < 3; kind++) begin
      logic [11:0] address;
      logic [31:0] data;
      address = (kind == 0) ? 12'h048 : 12'h008;
      data = (kind == 0) ? 32'h0011_0777 : ((kind == 1) ? 32'h0000_0004 : 32'h0000_0001);
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = address;
      apb_pwdata = data;
      apb_pstrb = 4'hF;
      @(negedge clk);
      apb_penable = 1'b1;
      @(negedge clk);
      fc_regs_commit = 1'b1;
      events_bits[EV_FRAME_START] = 1'b1;
      @(negedge clk);
      fc_regs_commit = 1'b0;
      events_bits[EV_FRAME_START] = 1'b0;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      idle(2);
      apb_read(address);
      pulse_commit();
      idle(2);
      apb_read(address);
      apb_read(12'h00C);
      apb_write(12'h008, 32'h0);
      pulse_commit();
    end
  endtask

  task automatic test_hold();
    test_name = "hold";
    apply_reset();
    apb_write(12'h008, 32'h0000_0004);
    pulse_commit();
    idle(2);
    apb_read(12'h008);
    apb_write(12'h008, 32'h0000_0001);
    write_random_shadow();
    apb_write(12'h008, 32'h0000_0005);
    apb_write(12'h108, 32'h0000_0007);
    pulse_commit();
    idle(2);
    apb_read(12'h00C);
    apb_read(12'h008);
    apb_read(12'h108);
    pulse_commit();
    idle(1);
    apb_write(12'h008, 32'h0000_0000, 4'h1);
    idle(1);
    pulse_commit();
    idle(2);
    apb_read(12'h008);
    apb_read(12'h108);
    apb_read(12'h00C);
    pulse_commit();
    idle(2);
    read_all();
  endtask

  task automatic test_w1c_and_irq();
    test_name = "w1c and irq";
    apply_reset();
    apb_write(12'h014, 32'h0000_FFFF);
    for (int e = 0; e < EVENTS_W; e++) begin
      pulse_events(EVENTS_W'(1 << e));
      idle(2);
      apb_read(12'h010);
      // clear in the same cycle as a new set of the same cause
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = 12'h010;
      apb_pwdata = 32'(1 << e);
      apb_pstrb = 4'hF;
      @(negedge clk);
      apb_penable = 1'b1;
      @(negedge clk);
      events_bits = EVENTS_W'(1 << e);
      @(negedge clk);
      events_bits = '0;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      idle(2);
      apb_read(12'h010);
      apb_write(12'h010, 32'(1 << e));
      idle(2);
      apb_read(12'h010);
    end

    // enable against status
    for (int round = 0; round < 20; round++) begin
      apb_write(12'h014, $urandom, 4'(1 + $urandom_range(0, 14)));
      pulse_events(EVENTS_W'($urandom));
      idle($urandom_range(0, 3));
      apb_write(12'h010, $urandom);
    end
    apb_write(12'h010, 32'hFFFF_FFFF);
    idle(3);
  endtask

  task automatic test_counters();
    test_name = "counters";
    apply_reset();
    for (int round = 0; round < 30; round++) begin
      pulse_events(EVENTS_W'($urandom));
      idle($urandom_range(0, 2));
    end
    read_all();

    // read sampled in the cycle of an increment
    for (int e = 2; e < EVENTS_W; e++) begin
      if (counter_index[e] < 0) continue;
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = fields[counter_index[e]].offset;
      @(negedge clk);
      apb_penable = 1'b1;
      events_bits = EVENTS_W'(1 << e);
      @(negedge clk);
      events_bits = '0;
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_read(fields[counter_index[e]].offset);
    end

    // clear in the cycle of an increment
    for (int e = 2; e < EVENTS_W; e++) begin
      if (counter_index[e] < 0) continue;
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b1;
      apb_paddr = fields[counter_index[e]].offset;
      apb_pwdata = $urandom;
      apb_pstrb = 4'($urandom);
      @(negedge clk);
      apb_penable = 1'b1;
      @(negedge clk);
      events_bits = EVENTS_W'(1 << e);
      @(negedge clk);
      events_bits = '0;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_read(fields[counter_index[e]].offset);
    end

    // saturation
    @(negedge clk);
    events_bits = '1;
    idle(CounterMax + 3);
    events_bits = '0;
    read_all();
    apb_write(fields[counter_index[EV_READ_ERROR]].offset, 32'h0, 4'h0);
    read_all();
  endtask

  task automatic test_gain();
    test_name = "gain readback";
    trk_regs_gain = 16'h5123;
    idle(3);
    apb_read(12'h018);
    trk_regs_gain = GAIN_ONE;
    idle(3);
    apb_read(12'h018);
  endtask

  task automatic test_reset_in_traffic();
    test_name = "reset in traffic";
    apply_reset();
    apb_write(12'h014, 32'h0000_00FF);
    apb_write(12'h048, 32'h0015_1234);
    pulse_commit();
    pulse_events(10'h3FF);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h044;
    apb_pwdata = 32'h0000_0F00;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    #2;
    rst_n = 1'b0;
    // the monitor checks pready low through reset
    idle(4);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    rst_n = 1'b1;
    idle(1);
    read_all();
  endtask

  // write one field and keep the other fields of its register
  task automatic write_field(int i, logic [31:0] field_value);
    bit is_mapped;
    logic [31:0] word;
    logic [31:0] mask;
    word = model_read(fields[i].offset, is_mapped);
    mask = ones(fields[i].msb - fields[i].lsb + 1) << fields[i].lsb;
    word = (word & ~mask) | ((field_value << fields[i].lsb) & mask);
    apb_write(fields[i].offset, word);
  endtask

  // the value that the block uses for a field, from the active copy or the merge settings
  function automatic logic [31:0] used_value(int i);
    return fields[i].hdr ? hdr_value(regs_hdr_cfg, i) : cfg_value(regs_cfg, i);
  endfunction

  // the value that a limit gives a field, with the other fields as they stand
  function automatic logic [31:0] limited_value(limit_t limit, logic [31:0] field_value);
    logic [31:0] trial[FIELD_COUNT];
    trial = value;
    trial[limit.index] = field_value;
    if (limit.at_commit) commit_limits(trial);
    else write_limits(limit.index, trial);
    return trial[limit.index];
  endfunction

  // values at and around the bounds, the ends of the field and a random one
  function automatic void edge_values(limit_t limit, ref logic [31:0] values[$]);
    int i = limit.index;
    logic [31:0] top = ones(fields[i].msb - fields[i].lsb + 1);
    logic [31:0] lowest = limited_value(limit, 32'h0);
    logic [31:0] highest = limited_value(limit, top);
    values.delete();
    values.push_back(32'h0);
    values.push_back(32'h1);
    values.push_back(top);
    values.push_back($urandom & top);
    for (int delta = -1; delta <= 1; delta++) begin
      values.push_back((lowest + 32'(delta)) & top);
      values.push_back((highest + 32'(delta)) & top);
    end
    if (limit.ref0 >= 0) values.push_back(value[limit.ref0] & top);
    if (limit.ref1 >= 0) values.push_back(value[limit.ref1] & top);
  endfunction

  task automatic test_limits();
    test_name = "field limits";
    apply_reset();
    spec_limits(limits);
    if (limits.size() != LIMIT_COUNT) $fatal(1, "limit table incomplete");
    foreach (limits[row]) begin
      limit_t limit = limits[row];
      int i = limit.index;
      int acted = 0;
      int kept = 0;
      for (int round = 0; round < 4; round++) begin
        logic [31:0] values[$];
        int others[2] = '{limit.ref0, limit.ref1};
        // the fields that a bound names, first at opposite ends, then at
        // their ends, equal or random
        foreach (others[k]) begin
          int other = others[k];
          logic [31:0] top;
          int choice;
          if (other < 0) continue;
          top = ones(fields[other].msb - fields[other].lsb + 1);
          if (round < 2) choice = ((round == 0) == (k == 0)) ? 1 : 0;
          else choice = $urandom_range(0, 3);
          case (choice)
            0: write_field(other, 32'h0);
            1: write_field(other, top);
            2: write_field(other, value[i]);
            default: write_field(other, $urandom & top);
          endcase
        end
        edge_values(limit, values);
        foreach (values[k]) begin
          logic [31:0] expected;
          expected = limited_value(limit, values[k]);
          if (expected !== values[k]) acted++;
          else kept++;
          write_field(i, values[k]);
          apb_read(fields[i].offset);
          pulse_commit();
          idle(1);
          check(used_value(i) === expected, $sformatf(
                "%s.%s written %h is committed as %h, expected %h",
                limit.register,
                limit.field,
                values[k],
                used_value(i),
                expected
                ));
        end
      end
      // each rule is seen both changing a value and leaving one alone
      check(acted > 0 && kept > 0, $sformatf(
            "%s.%s limit not exercised, %0d changed and %0d kept",
            limit.register,
            limit.field,
            acted,
            kept
            ));
    end

    // fields used as written, each at both ends and at a random value
    foreach (fields[i]) begin
      bit limited = 1'b0;
      logic [31:0] top;
      foreach (limits[row]) if (limits[row].index == i) limited = 1'b1;
      if (limited || fields[i].access != ACC_RW || !(fields[i].shadowed || fields[i].hdr)) continue;
      top = ones(fields[i].msb - fields[i].lsb + 1);
      for (int k = 0; k < 3; k++) begin
        logic [31:0] written = (k == 0) ? 32'h0 : ((k == 1) ? top : ($urandom & top));
        write_field(i, written);
        pulse_commit();
        idle(1);
        if (fields[i].cfg == "") continue;
        check(used_value(i) === written, $sformatf(
              "%s.%s written %h is committed as %h",
              fields[i].register,
              fields[i].field,
              written,
              used_value(i)
              ));
      end
    end

    // unaligned bases and stride, zone rectangles inverted and beyond the frame
    apb_write(12'h080, 32'h1234_567F);
    apb_write(12'h088, 32'hFFFF_FFFF);
    apb_write(12'h090, 32'h0000_0019);
    apb_write(12'h098, 32'h0000_0FFF);
    apb_write(12'h0A0, 32'h8000_000F);
    apb_write(12'h0A8, 32'h0000_0101);
    apb_write(12'h100 + 12'h10 * 3, 32'h0032_0064);
    apb_write(12'h104 + 12'h10 * 3, 32'h0FFF_0BB8);
    apb_write(12'h100 + 12'h10 * 7, 32'h0FFF_0F00);
    apb_write(12'h104 + 12'h10 * 7, 32'h0010_0020);
    apb_write(12'h108 + 12'h10 * 7, 32'h0000_0007);
    pulse_commit();
    idle(2);
    check(regs_cfg.model_base[31:0] == 32'h1234_5640, "model base not rounded down to 64 bytes");
    check(regs_cfg.mask_base0[31:0] == 32'hFFFF_FFF0, "mask base not rounded down to 16 bytes");
    check(regs_cfg.tile_base0[31:0] == 32'h8000_0000, "tile base not rounded down to 16 bytes");
    check(regs_cfg.mask_stride == 16'h0FF0, "mask stride not rounded down to 16 bytes");
    check(regs_cfg.zone[3].x0 == 12'h064 && regs_cfg.zone[3].x1 == 12'h033,
          "inverted zone not kept inverted");
    check(regs_cfg.zone[7].x1 == 12'hFFF && regs_cfg.zone[3].y1 == 12'hFFF,
          "zone beyond the frame not kept as written");
    read_all();
    apply_reset();
  endtask

  // zone x corners at pair granularity, reads as written
  task automatic test_zone_pairs();
    logic [11:0] corners[6][2] = '{
        '{12'd5, 12'd8},
        '{12'd4, 12'd9},
        '{12'd5, 12'd4},
        '{12'd7, 12'd5},
        '{12'd0, 12'd0},
        '{12'hFFF, 12'hFFE}
    };
    logic [11:0] aligned[6][2] = '{
        '{12'd4, 12'd9},
        '{12'd4, 12'd9},
        '{12'd4, 12'd5},
        '{12'd6, 12'd5},
        '{12'd0, 12'd1},
        '{12'hFFE, 12'hFFF}
    };
    test_name = "zone pairs";
    apply_reset();
    foreach (corners[k]) begin
      int zone = k + 4;
      logic [11:0] address = 12'(12'h100 + 12'h10 * zone);
      apb_write(address, {4'h0, corners[k][1], 4'h0, corners[k][0]});
      pulse_commit();
      idle(1);
      check(regs_cfg.zone[zone].x0 == aligned[k][0] && regs_cfg.zone[zone].x1 == aligned[k][1],
            $sformatf(
            "zone %0d x %0d..%0d committed as %0d..%0d, expected %0d..%0d",
            zone,
            corners[k][0],
            corners[k][1],
            regs_cfg.zone[zone].x0,
            regs_cfg.zone[zone].x1,
            aligned[k][0],
            aligned[k][1]
            ));
      apb_read(address);
      check(last_rdata == {4'h0, corners[k][1], 4'h0, corners[k][0]},
            "zone x corners not read back as written");
    end

    // a held commit keeps the aligned corners of the last taken commit
    apb_write(12'h008, 32'h0000_0001);
    apb_write(12'h100 + 12'h10 * 4, 32'h0003_0003);
    pulse_commit();
    idle(1);
    check(regs_cfg.zone[4].x0 == 12'd4 && regs_cfg.zone[4].x1 == 12'd9,
          "held commit changed a zone");
    apb_write(12'h008, 32'h0000_0000);
    pulse_commit();
    idle(1);
    check(regs_cfg.zone[4].x0 == 12'd2 && regs_cfg.zone[4].x1 == 12'd3,
          "zone written under hold not aligned at the next commit");
    apply_reset();
  endtask

  // frames done back to back, counted one each
  task automatic test_done_count();
    logic [31:0] expected;
    test_name = "frames done";
    apply_reset();
    apb_write(12'h014, 32'h0000_0002);
    expected = 0;

    // two, then three frames done in neighbouring cycles
    for (int run = 2; run <= 3; run++) begin
      @(negedge clk);
      events_bits[EV_FRAME_DONE] = 1'b1;
      idle(run);
      events_bits[EV_FRAME_DONE] = 1'b0;
      expected += run;
      idle(2);
      apb_read(12'h01C);
      check(last_rdata == expected, $sformatf(
            "DONE_COUNT %0d after %0d frames done", last_rdata, expected));
      apb_read(12'h010);
      check(last_rdata[EV_FRAME_DONE], "FRAME_DONE not set");
      apb_write(12'h010, 32'h0000_0002);
    end

    // one cycle apart, and along with every other event
    for (int round = 0; round < 8; round++) begin
      @(negedge clk);
      events_bits = EVENTS_W'($urandom) | EVENTS_W'(1 << EV_FRAME_DONE);
      @(negedge clk);
      events_bits = '0;
      expected++;
    end
    apb_read(12'h01C);
    check(last_rdata == expected, $sformatf(
          "DONE_COUNT %0d after %0d frames done", last_rdata, expected));

    // read sampled in the cycle of an increment, then in the cycles around it
    for (int offset = -1; offset <= 2; offset++) begin
      @(negedge clk);
      apb_psel = 1'b1;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      apb_paddr = 12'h01C;
      events_bits[EV_FRAME_DONE] = (offset == -1);
      @(negedge clk);
      apb_penable = 1'b1;
      events_bits[EV_FRAME_DONE] = (offset == 0);
      @(negedge clk);
      events_bits[EV_FRAME_DONE] = (offset == 1);
      @(negedge clk);
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      events_bits[EV_FRAME_DONE] = (offset == 2);
      @(negedge clk);
      events_bits = '0;
      check(last_rdata == expected + 32'(offset < 0), $sformatf(
            "DONE_COUNT read %0d with an increment at %0d, expected %0d",
            last_rdata,
            offset,
            expected + 32'(offset < 0)
            ));
      expected++;
    end

    // a write is ignored, even against an increment
    apb_write(12'h01C, 32'hFFFF_FFFF);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h01C;
    apb_pwdata = 32'h0;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    events_bits[EV_FRAME_DONE] = 1'b1;
    @(negedge clk);
    events_bits = '0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    expected++;
    apb_read(12'h01C);
    check(last_rdata == expected, $sformatf(
          "DONE_COUNT %0d after a write, expected %0d", last_rdata, expected));

    // a long unbroken run
    @(negedge clk);
    events_bits[EV_FRAME_DONE] = 1'b1;
    idle(1000);
    events_bits = '0;
    expected += 1000;
    apb_read(12'h01C);
    check(last_rdata == expected, $sformatf(
          "DONE_COUNT %0d after a run, expected %0d", last_rdata, expected));
    apb_write(12'h010, 32'hFFFF_FFFF);
    apply_reset();
    apb_read(12'h01C);
    check(last_rdata == 0, "DONE_COUNT not cleared by reset");
  endtask

  // hdr commits: counted unless held, apart from the frame controller's commit
  task automatic pulse_hdr_start(bit with_commit = 1'b0);
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b1;
    fc_regs_commit = with_commit;
    events_bits[EV_FRAME_START] = with_commit;
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b0;
    fc_regs_commit = 1'b0;
    events_bits[EV_FRAME_START] = 1'b0;
  endtask

  task automatic test_hdr_commit();
    int index_ratio;
    int ratio_rows;
    logic [31:0] count_before;
    test_name = "hdr commit";
    apply_reset();
    index_ratio = find_field("HDR_RATIO", "RATIO");

    for (int round = 0; round < 6; round++) begin
      write_random_shadow();
      apb_write(12'h008, 32'(round % 3 == 1));
      pulse_hdr_start(round >= 3);
      idle(1);
      apb_read(12'h020);
      apb_read(12'h00C);
    end
    apb_write(12'h008, 32'h0);

    // a write whose second access cycle is the clock of the long start of frame
    apb_write(12'h304, 32'h0000_0200);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h304;
    apb_pwdata = 32'h0000_0A00;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b1;
    #1;
    check(apb_pready === 1'b1, "write not in its second access cycle");
    check(regs_hdr_cfg.ratio === 13'h0200, $sformatf(
          "ratio %h offered in the clock of the write, expected the old 0200", regs_hdr_cfg.ratio));
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    #1;
    check(regs_hdr_cfg.ratio === 13'h0A00, "ratio write not offered after its transfer");

    // HOLD written in the clock of the long start of frame
    count_before = hdr_frame_count;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b1;
    apb_paddr = 12'h008;
    apb_pwdata = 32'h0000_0001;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b1;
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    idle(1);
    apb_read(12'h020);
    check(last_rdata == count_before + 1, "HOLD written with the hdr commit held it");
    pulse_hdr_start();
    apb_read(12'h020);
    check(last_rdata == count_before + 1, "held hdr commit counted");
    apb_write(12'h008, 32'h0);

    // read sampled in the cycle of an increment returns the value before it
    count_before = hdr_frame_count;
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = 12'h020;
    @(negedge clk);
    apb_penable = 1'b1;
    events_bits[EV_HDR_START] = 1'b1;
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b0;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    check(last_rdata == count_before, "HDR_FRAME_COUNT read as it increments");

    // a run of commits, the ratio at and beyond both limits
    ratio_rows = 0;
    foreach (limits[row]) begin
      if (limits[row].index != index_ratio) continue;
      ratio_rows++;
      for (int k = 0; k < 5; k++) begin
        logic [31:0] ratios[5] = '{32'h0, 32'h0FF, 32'h100, 32'h1000, 32'h1FFF};
        write_field(index_ratio, ratios[k]);
        idle(1);
        check(regs_hdr_cfg.ratio === limited_value(limits[row], ratios[k]), $sformatf(
              "ratio written %h offered as %h", ratios[k], regs_hdr_cfg.ratio));
      end
    end
    check(ratio_rows == 1, "no limit row of HDR_RATIO.RATIO in the specification");
    @(negedge clk);
    events_bits[EV_HDR_START] = 1'b1;
    idle(300);
    events_bits[EV_HDR_START] = 1'b0;
    apb_read(12'h020);
    check(last_rdata == hdr_frame_count, "HDR_FRAME_COUNT after a run");
    check(hdr_frame_count > 300, "hdr commits of the run not counted");
    read_all();
    apply_reset();
    apb_read(12'h020);
    check(last_rdata == 0, "HDR_FRAME_COUNT not cleared by reset");
  endtask

  task automatic test_unmapped();
    test_name = "unmapped";
    apply_reset();
    for (int word = 0; word < 1024; word++) begin
      apb_read(12'(word << 2));
    end
    for (int word = 0; word < 1024; word++) begin
      if (mapped[word]) continue;
      apb_write(12'(word << 2), 32'hFFFF_FFFF);
      check(last_slverr === 1'b1, $sformatf("no pslverr on write to %h", word << 2));
    end
    read_all();
  endtask

  initial begin
    // a falling edge, so the asynchronous reset acts before the first clock
    #1 rst_n = 1'b0;
    spec_fields(fields);
    spec_events(events);
    if (fields.size() != FIELD_COUNT || events.size() != EVENTS_W)
      $fatal(1, "specification tables incomplete");
    foreach (fields[i]) mapped[fields[i].offset>>2] = 1'b1;
    index_hold = find_field("CTRL", "HOLD");
    index_status = find_field("IRQ_STATUS", "STATUS");
    index_enable = find_field("IRQ_ENABLE", "ENABLE");
    index_frame_count = find_field("FRAME_COUNT", "COUNT");
    index_done_count = find_field("DONE_COUNT", "COUNT");
    index_hdr_frame_count = find_field("HDR_FRAME_COUNT", "COUNT");
    index_gain = find_field("GAIN", "GAIN");
    foreach (counter_index[e]) counter_index[e] = -1;
    foreach (events[e]) begin
      if (!events[e].has_counter) continue;
      foreach (fields[i]) begin
        if (fields[i].offset == events[e].counter) counter_index[events[e].bit_index] = i;
      end
    end
    model_reset();

    test_reset_values();
    test_first_cycle();
    test_masks();
    test_commit();
    test_hold();
    test_w1c_and_irq();
    test_counters();
    test_gain();
    test_reset_in_traffic();
    test_limits();
    test_zone_pairs();
    test_done_count();
    test_hdr_commit();
    test_unmapped();

    idle(4);
    if (errors != 0) begin
      $display("tb_regs: FAIL, %0d of %0d checks failed", errors, checks);
      $fatal(1, "register tests failed");
    end
    $display("tb_regs: PASS, %0d checks", checks);
    $finish;
  end

endmodule

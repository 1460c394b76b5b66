// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_regs_chk
  import egb_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 apb_psel,
    input logic                                 apb_penable,
    input logic                                 apb_pwrite,
    input logic        [  APB_ADDR_W-1:0]       apb_paddr,
    input logic        [  APB_DATA_W-1:0]       apb_pwdata,
    input logic        [APB_DATA_W/8-1:0]       apb_pstrb,
    input logic        [             2:0]       apb_pprot,
    input logic                                 apb_pready,
    input logic                                 apb_pslverr,
    input logic                                 irq,
    input logic                                 fc_regs_commit,
    input egb_events_t                          regs_events,
    input egb_cfg_t                             regs_cfg,
    input egb_cfg_t                             cfg_shadow_q,
    input egb_hdr_cfg_t                         regs_hdr_cfg,
    input egb_hdr_cfg_t                         hdr_shadow_q,
    input logic                                 regs_hold,
    input logic                                 ctrl_hold_q,
    input logic                                 write_fire,
    input logic        [    EVENTS_W-1:0]       irq_status_q,
    input logic        [    EVENTS_W-1:0]       irq_enable_q,
    input logic        [            12:0]       error_clear,
    input logic        [            12:0]       error_increment,
    input logic        [            12:0][15:0] error_count_q,
    input logic        [            31:0]       done_count_q,
    input logic        [            31:0]       hdr_frame_count_q
);

  localparam int unsigned COUNTERS = 13;
  localparam int unsigned FC_COUNTERS = 8;
  localparam int unsigned ERROR_COUNT_W = 16;
  localparam logic [APB_ADDR_W-3:0] WORD_IRQ_STATUS = 10'(12'h010 >> 2);
  localparam logic [APB_ADDR_W-3:0] WORD_IRQ_ENABLE = 10'(12'h014 >> 2);
  localparam logic [APB_ADDR_W-3:0] WORD_COUNT_FIRST = 10'(12'h0C0 >> 2);

  // event of each counter, the counters at 0x0C0 to 0x0F0 in address order
  function automatic int unsigned counter_event(int unsigned counter);
    return (counter < FC_COUNTERS) ? int'(EV_OVERFLOW) + counter
        : int'(EV_HDR_MISS) + counter - FC_COUNTERS;
  endfunction

  logic apb_setup;
  logic apb_access;

  // the shadow copy as the commit takes it, after the field limits
  function automatic egb_cfg_t limited(egb_cfg_t cfg);
    egb_cfg_t result;
    logic [VARREG_W-1:0] floor_value;
    logic [11:0] line_beats;
    result = cfg;
    floor_value = (cfg.var_min == '0) ? VARREG_W'(1) : cfg.var_min;
    line_beats = 12'((13'(cfg.width) + 13'd63) >> 6);
    result.alpha = (cfg.alpha == '0) ? ALPHA_W'(1) : cfg.alpha;
    result.k2 = (cfg.k2 == '0) ? K2_W'(1) : cfg.k2;
    result.init_weight = (cfg.init_weight == '0) ? WEIGHT_W'(1) : cfg.init_weight;
    result.var_min = floor_value;
    result.var_max = (cfg.var_max < floor_value) ? floor_value : cfg.var_max;
    result.init_var = (cfg.init_var < floor_value) ? floor_value
        : ((cfg.init_var > result.var_max) ? result.var_max : cfg.init_var);
    result.track_clamp_lo = (cfg.track_clamp_lo > GAIN_ONE) ? GAIN_ONE : cfg.track_clamp_lo;
    result.track_clamp_hi = (cfg.track_clamp_hi < GAIN_ONE) ? GAIN_ONE : cfg.track_clamp_hi;
    result.shadow_en = cfg.shadow_en && (cfg.shadow_lo <= cfg.shadow_hi);
    if (cfg.mask_stride[15:4] < line_beats) begin
      result.mask_stride[15:4] = line_beats;
    end
    for (int zone = 0; zone < ZONES; zone++) begin
      result.zone[zone].x0[0] = 1'b0;
      result.zone[zone].x1[0] = 1'b1;
    end
    return result;
  endfunction

  assign apb_setup  = apb_psel && !apb_penable;
  assign apb_access = apb_psel && apb_penable;

  // reference registers, written in the cycle the transfer completes
  logic apb_complete;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [EVENTS_W-1:0] written_bits;
  logic status_write;
  logic enable_write;
  logic [COUNTERS-1:0] count_write;
  logic [EVENTS_W-1:0] status_ref_q;
  logic [EVENTS_W-1:0] enable_ref_q;
  logic [EVENTS_W-1:0] clash_q;
  logic [COUNTERS-1:0][ERROR_COUNT_W:0] count_ref_q;

  assign apb_complete = apb_access && apb_pready;

  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      strobe_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign written_bits = EVENTS_W'(apb_pwdata & strobe_mask);
  assign status_write = apb_complete && apb_pwrite &&
      (apb_paddr[APB_ADDR_W-1:2] == WORD_IRQ_STATUS);
  assign enable_write = apb_complete && apb_pwrite &&
      (apb_paddr[APB_ADDR_W-1:2] == WORD_IRQ_ENABLE);

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count_write
    assign count_write[counter] = apb_complete && apb_pwrite &&
        (apb_paddr[APB_ADDR_W-1:2] == WORD_COUNT_FIRST + 10'(counter));
  end

  // counted without a ceiling and compared against the saturated value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_ref_q <= '0;
      enable_ref_q <= '0;
      clash_q <= '0;
      count_ref_q <= '0;
    end else begin
      status_ref_q <= (status_write ? (status_ref_q & ~written_bits) : status_ref_q) | regs_events;
      if (enable_write) begin
        enable_ref_q <= (enable_ref_q & ~EVENTS_W'(strobe_mask)) | written_bits;
      end
      clash_q <= status_write ? (written_bits & regs_events) : '0;
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (count_write[counter]) begin
          count_ref_q[counter] <= (ERROR_COUNT_W + 1)'(regs_events[counter_event(counter)]);
        end else if (regs_events[counter_event(counter)] && (count_ref_q[counter] != '1)) begin
          count_ref_q[counter] <= count_ref_q[counter] + 1'b1;
        end
      end
    end
  end

  // Values after |=> are compared with flops of their own, not with $stable or
  // $past, because the simulator runs those functions there many times slower.
  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_W/8-1:0] pstrb_q;
  logic [2:0] pprot_q;
  logic [APB_DATA_W-1:0] pwdata_q;

  always_ff @(posedge clk) begin
    paddr_q  <= apb_paddr;
    pwrite_q <= apb_pwrite;
    pstrb_q  <= apb_pstrb;
    pprot_q  <= apb_pprot;
    pwdata_q <= apb_pwdata;
  end

  // apb manager side
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("penable without psel");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(apb_access) |-> $past(apb_setup))
  else $error("access phase without a setup phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("setup phase not followed by access");

  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_access && !apb_pready) |=> apb_access && (apb_paddr == paddr_q)
      && (apb_pwrite == pwrite_q) && (apb_pstrb == pstrb_q) && (apb_pprot == pprot_q)
      && (!apb_pwrite || (apb_pwdata == pwdata_q)))
  else $error("request changed while waiting");

  // apb subordinate side
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_access)
  else $error("pready outside the access phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else $error("pslverr without pready");

  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> !apb_pready ##1 apb_pready)
  else $error("transfer without exactly one wait state");

  // The first edge of a run is left out. A random start state can hold the
  // synchronized reset low from the start, and the simulator then applies the
  // asynchronous reset at that edge, not before it.
  assert property (@(posedge clk) 1'b1 ##1 !rst_n |-> !apb_pready)
  else $error("pready during reset");

  // interrupt
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (irq == $past(
      |(irq_status_q & irq_enable_q)
  )))
  else $error("irq does not follow status and enable");

  assert property (@(posedge clk) disable iff (!rst_n) (irq_status_q & clash_q) == clash_q)
  else $error("W1C write cleared a status bit set in the same cycle");

  assert property (@(posedge clk) disable iff (!rst_n) irq_status_q == status_ref_q)
  else $error("IRQ_STATUS differs from the register rules");

  assert property (@(posedge clk) disable iff (!rst_n) irq_enable_q == enable_ref_q)
  else $error("IRQ_ENABLE differs from the register rules");

  // active copy changes only at a commit
  assert property (@(posedge clk) disable iff (!rst_n) !$past(fc_regs_commit) |-> $stable(regs_cfg))
  else $error("active configuration changed without a commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_regs_commit && !ctrl_hold_q) |=> (regs_cfg == limited(
      $past(cfg_shadow_q)
  )))
  else $error("commit did not copy the shadow configuration");

  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_cfg.alpha != '0) && (regs_cfg.k2 != '0) && (regs_cfg.init_weight != '0)
      && (regs_cfg.var_min != '0) && (regs_cfg.var_min <= regs_cfg.init_var)
      && (regs_cfg.init_var <= regs_cfg.var_max) && (regs_cfg.track_clamp_lo <= GAIN_ONE)
      && (regs_cfg.track_clamp_hi >= GAIN_ONE)
      && (!regs_cfg.shadow_en || (regs_cfg.shadow_lo <= regs_cfg.shadow_hi)))
  else $error("active configuration outside its limits");

  for (genvar zone = 0; zone < ZONES; zone++) begin : g_zone_pairs
    assert property (@(posedge clk) disable iff (!rst_n)
        !regs_cfg.zone[zone].x0[0] && regs_cfg.zone[zone].x1[0])
    else $error("active zone x corners not pair aligned");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_regs_commit && ctrl_hold_q) |=> !regs_cfg.model_reset && (regs_cfg.zone_reset == '0))
  else $error("held commit kept a command");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_regs_commit && !ctrl_hold_q && !write_fire) |=>
      !cfg_shadow_q.model_reset && (cfg_shadow_q.zone_reset == '0))
  else $error("taken command still pending");

  // frame size stays legal
  assert property (@(posedge clk) disable iff (!rst_n)
      (cfg_shadow_q.width >= COORD_W'(MIN_WIDTH)) && (cfg_shadow_q.width <= COORD_W'(MAX_WIDTH))
      && !cfg_shadow_q.width[0] && (cfg_shadow_q.height >= COORD_W'(MIN_HEIGHT))
      && (cfg_shadow_q.height <= COORD_W'(MAX_HEIGHT)))
  else $error("frame size out of range");

  // frames done, each pulse counted once and wrapping
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (done_count_q == $past(
      done_count_q
  ) + 32'($past(
      regs_events.frame_done
  ))))
  else $error("DONE_COUNT differs from the frame done pulses");

  // hdr commits not held, each counted once and wrapping
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (hdr_frame_count_q == $past(
      hdr_frame_count_q
  ) + 32'($past(
      regs_events.hdr.start && !ctrl_hold_q
  ))))
  else $error("HDR_FRAME_COUNT differs from the hdr commits not held");

  // hdr settings: shadow copy changed only by a write, presented with the ratio limit
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      write_fire
  ) |-> (hdr_shadow_q == $past(
      hdr_shadow_q
  )))
  else $error("hdr settings changed without a write");

  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_hdr_cfg.ratio >= HDR_RATIO_MIN) && (regs_hdr_cfg.ratio <= HDR_RATIO_MAX)
      && ((hdr_shadow_q.ratio < HDR_RATIO_MIN) || (hdr_shadow_q.ratio > HDR_RATIO_MAX)
      || (regs_hdr_cfg.ratio == hdr_shadow_q.ratio)))
  else $error("hdr ratio outside its limits or changed within them");

  assert property (@(posedge clk) disable iff (!rst_n)
      (regs_hdr_cfg.enable == hdr_shadow_q.enable) && (regs_hdr_cfg.knee == hdr_shadow_q.knee)
      && (regs_hdr_cfg.slope == hdr_shadow_q.slope) && (regs_hdr_cfg.ghost == hdr_shadow_q.ghost)
      && (regs_hdr_cfg.curve == hdr_shadow_q.curve))
  else $error("hdr settings differ from their shadow copy");

  assert property (@(posedge clk) disable iff (!rst_n) regs_hold == ctrl_hold_q)
  else $error("hold output differs from CTRL.HOLD");

  // error counters never wrap
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    assert property (@(posedge clk) disable iff (!rst_n)
        error_count_q[counter] == ((count_ref_q[counter] > (ERROR_COUNT_W + 1)'(16'hFFFF)) ?
        16'hFFFF : ERROR_COUNT_W'(count_ref_q[counter])))
    else $error("error counter differs from its event count");
    assert property (@(posedge clk) disable iff (!rst_n) ($past(
        error_count_q[counter]
    ) == 16'hFFFF) && !$past(
        error_clear[counter]
    ) |-> (error_count_q[counter] == 16'hFFFF))
    else $error("error counter wrapped");

    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && !$past(
        error_clear[counter]
    ) && (error_count_q[counter] != $past(
        error_count_q[counter]
    )) |-> (error_count_q[counter] == $past(
        error_count_q[counter]
    ) + 16'd1) && $past(
        error_increment[counter]
    ))
    else $error("error counter moved by other than one increment");

    assert property (@(posedge clk) disable iff (!rst_n)
        error_clear[counter] |=> (error_count_q[counter] == 16'($past(
        error_increment[counter]
    ))))
    else $error("error counter not cleared");
  end

endmodule

bind egb_regs egb_regs_chk u_egb_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite(apb_pwrite),
    .apb_paddr(apb_paddr),
    .apb_pwdata(apb_pwdata),
    .apb_pstrb(apb_pstrb),
    .apb_pprot(apb_pprot),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .fc_regs_commit(fc_regs_commit),
    .regs_events(regs_events),
    .regs_cfg(regs_cfg),
    .cfg_shadow_q(cfg_shadow_q),
    .regs_hdr_cfg(regs_hdr_cfg),
    .hdr_shadow_q(hdr_shadow_q),
    .regs_hold(regs_hold),
    .ctrl_hold_q(ctrl_hold_q),
    .write_fire(write_fire),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .error_clear(error_clear),
    .error_increment(error_increment),
    .error_count_q(error_count_q),
    .done_count_q(done_count_q),
    .hdr_frame_count_q(hdr_frame_count_q)
);

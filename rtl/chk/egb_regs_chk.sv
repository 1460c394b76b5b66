// the assertions sample rst_n in disable iff, which is not a flop use of the reset
/* verilator lint_off SYNCASYNCNET */
module egb_regs_chk
  import egb_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              apb_psel,
    input logic                              apb_penable,
    input logic                              apb_pwrite,
    input logic     [  APB_ADDR_W-1:0]       apb_paddr,
    input logic     [  APB_DATA_W-1:0]       apb_pwdata,
    input logic     [APB_DATA_W/8-1:0]       apb_pstrb,
    input logic     [             2:0]       apb_pprot,
    input logic                              apb_pready,
    input logic                              apb_pslverr,
    input logic                              irq,
    input logic                              fc_regs_commit,
    input egb_cfg_t                          regs_cfg,
    input egb_cfg_t                          cfg_shadow_q,
    input logic                              ctrl_hold_q,
    input logic                              write_fire,
    input logic     [    EVENTS_W-1:0]       irq_status_q,
    input logic     [    EVENTS_W-1:0]       irq_enable_q,
    input logic     [             7:0]       error_clear,
    input logic     [             7:0]       error_increment,
    input logic     [             7:0][15:0] error_count_q
);

  logic apb_setup;
  logic apb_access;

  assign apb_setup  = apb_psel && !apb_penable;
  assign apb_access = apb_psel && apb_penable;

  // apb manager side
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("penable without psel");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(apb_access) |-> $past(apb_setup))
  else $error("access phase without a setup phase");

  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access)
  else $error("setup phase not followed by access");

  assert property (@(posedge clk) disable iff (!rst_n)
      (apb_access && !apb_pready) |=> apb_access && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pstrb
  ) && $stable(
      apb_pprot
  ) && (!apb_pwrite || $stable(
      apb_pwdata
  )))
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

  // active copy changes only at a commit
  assert property (@(posedge clk) disable iff (!rst_n) !$past(fc_regs_commit) |-> $stable(regs_cfg))
  else $error("active configuration changed without a commit");

  assert property (@(posedge clk) disable iff (!rst_n)
      (fc_regs_commit && !ctrl_hold_q) |=> (regs_cfg == $past(
      cfg_shadow_q
  )))
  else $error("commit did not copy the shadow configuration");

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

  // error counters never wrap
  for (genvar counter = 0; counter < 8; counter++) begin : g_counter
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
    .regs_cfg(regs_cfg),
    .cfg_shadow_q(cfg_shadow_q),
    .ctrl_hold_q(ctrl_hold_q),
    .write_fire(write_fire),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .error_clear(error_clear),
    .error_increment(error_increment),
    .error_count_q(error_count_q)
);

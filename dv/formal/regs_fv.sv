module regs_fv
  import egb_pkg::*;
(
    input logic                          clk,
    input logic                          apb_psel,
    input logic                          apb_penable,
    input logic                          apb_pwrite,
    input logic [        APB_ADDR_W-1:0] apb_paddr,
    input logic [        APB_DATA_W-1:0] apb_pwdata,
    input logic [      APB_DATA_W/8-1:0] apb_pstrb,
    input logic [                   2:0] apb_pprot,
    input logic                          fc_regs_commit,
    input egb_events_t                   regs_events,
    input logic [            GAIN_W-1:0] trk_regs_gain,
    input logic                          stats_regs_zone_valid,
    input logic [ZONES-1:0][31:0]        stats_regs_zone_count,
    input logic [              31:0]     stats_regs_zone_frame
);

  localparam int unsigned COUNTERS = 13;
  localparam int unsigned FC_COUNTERS = 8;
  localparam int unsigned COUNT_W = 16;
  localparam logic [APB_ADDR_W-3:0] WORD_IRQ_STATUS = 10'(12'h010 >> 2);
  localparam logic [APB_ADDR_W-3:0] WORD_IRQ_ENABLE = 10'(12'h014 >> 2);
  localparam logic [APB_ADDR_W-3:0] WORD_COUNT_FIRST = 10'(12'h0C0 >> 2);

  logic rst_n = 1'b0;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;
  egb_cfg_t regs_cfg;
  egb_hdr_cfg_t regs_hdr_cfg;
  logic regs_hold;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  egb_regs u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .fc_regs_commit       (fc_regs_commit),
      .regs_cfg             (regs_cfg),
      .regs_hdr_cfg         (regs_hdr_cfg),
      .regs_hold            (regs_hold),
      .regs_events          (regs_events),
      .trk_regs_gain        (trk_regs_gain),
      .stats_regs_zone_valid(stats_regs_zone_valid),
      .stats_regs_zone_count(stats_regs_zone_count),
      .stats_regs_zone_frame(stats_regs_zone_frame)
  );

  // apb manager rules
  logic setup_q;
  logic access_wait_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_DATA_W/8-1:0] pstrb_q;
  logic access;
  logic complete;

  assign access = apb_psel && apb_penable;
  assign complete = access && apb_pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      access_wait_q <= 1'b0;
    end else begin
      setup_q <= apb_psel && !apb_penable;
      access_wait_q <= access && !apb_pready;
    end
  end

  always_ff @(posedge clk) begin
    paddr_q  <= apb_paddr;
    pwrite_q <= apb_pwrite;
    pwdata_q <= apb_pwdata;
    pstrb_q  <= apb_pstrb;
  end

  always_comb begin
    if (!rst_n) begin
      assume (!apb_psel);
    end
    if (apb_penable) begin
      assume (apb_psel);
    end
    if (access) begin
      assume (setup_q || access_wait_q);
    end
    if (setup_q || access_wait_q) begin
      assume (access && (apb_paddr == paddr_q) && (apb_pwrite == pwrite_q) &&
              (apb_pwdata == pwdata_q) && (apb_pstrb == pstrb_q));
    end
  end

  // event of each counter, the counters at 0x0C0 to 0x0F0 in address order
  function automatic int unsigned counter_event(int unsigned counter);
    return (counter < FC_COUNTERS) ? int'(EV_OVERFLOW) + counter
        : int'(EV_HDR_MISS) + counter - FC_COUNTERS;
  endfunction

  // reference registers, written in the cycle the transfer completes
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [EVENTS_W-1:0] write_bits;
  logic status_write;
  logic enable_write;
  logic [COUNTERS-1:0] count_write;
  logic [EVENTS_W-1:0] status_ref_q;
  logic [EVENTS_W-1:0] enable_ref_q;
  logic irq_ref_q;
  logic [COUNTERS-1:0][COUNT_W:0] count_ref_q;

  always_comb begin
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      strobe_mask[lane*8+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign write_bits = EVENTS_W'(apb_pwdata & strobe_mask);
  assign status_write = complete && apb_pwrite && (apb_paddr[APB_ADDR_W-1:2] == WORD_IRQ_STATUS);
  assign enable_write = complete && apb_pwrite && (apb_paddr[APB_ADDR_W-1:2] == WORD_IRQ_ENABLE);

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_count_write
    assign count_write[counter] = complete && apb_pwrite &&
        (apb_paddr[APB_ADDR_W-1:2] == WORD_COUNT_FIRST + 10'(counter));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_ref_q <= '0;
      enable_ref_q <= '0;
      irq_ref_q <= 1'b0;
      count_ref_q <= '0;
    end else begin
      status_ref_q <= (status_write ? (status_ref_q & ~write_bits) : status_ref_q) | regs_events;
      if (enable_write) begin
        enable_ref_q <= (enable_ref_q & ~EVENTS_W'(strobe_mask)) | write_bits;
      end
      irq_ref_q <= |(status_ref_q & enable_ref_q);
      for (int counter = 0; counter < COUNTERS; counter++) begin
        // counted without a ceiling, then compared against the saturated value
        if (count_write[counter]) begin
          count_ref_q[counter] <= (COUNT_W + 1)'(regs_events[counter_event(counter)]);
        end else if (regs_events[counter_event(counter)] && (count_ref_q[counter] != '1)) begin
          count_ref_q[counter] <= count_ref_q[counter] + 1'b1;
        end
      end
    end
  end

  // events a write clearing the same status bit meets
  logic [EVENTS_W-1:0] clash_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clash_q <= '0;
    end else begin
      clash_q <= status_write ? (write_bits & regs_events) : '0;
    end
  end

  logic [COUNTERS-1:0][COUNT_W-1:0] count_prev_q;
  logic [COUNTERS-1:0] count_cleared_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      count_cleared_q <= '0;
    end else begin
      started_q <= 1'b1;
      count_cleared_q <= count_write;
    end
  end

  always_ff @(posedge clk) begin
    count_prev_q <= u_dut.error_count_q;
  end

  always_comb begin
    if (rst_n) begin
      w1c_keeps_set : assert ((u_dut.irq_status_q & clash_q) == clash_q);
      status_matches : assert (u_dut.irq_status_q == status_ref_q);
      enable_matches : assert (u_dut.irq_enable_q == enable_ref_q);
      irq_follows : assert (irq == irq_ref_q);
    end
  end

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter
    always_comb begin
      if (rst_n) begin
        counter_matches : assert (u_dut.error_count_q[counter] ==
            ((count_ref_q[counter] > (COUNT_W + 1)'(16'hFFFF)) ? 16'hFFFF :
             COUNT_W'(count_ref_q[counter])));
      end
      if (rst_n && started_q && !count_cleared_q[counter] &&
          (count_prev_q[counter] == 16'hFFFF)) begin
        counter_no_wrap : assert (u_dut.error_count_q[counter] == 16'hFFFF);
      end
    end
  end

  // unused outputs
  logic unused;
  assign unused = ^{apb_prdata, apb_pslverr, regs_cfg, regs_hdr_cfg, regs_hold};

endmodule

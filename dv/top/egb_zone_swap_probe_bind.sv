bind egb_regs egb_zone_swap_probe u_zone_swap_probe (
    .clk(clk),
    .rst_n(rst_n),
    .stats_regs_zone_valid(stats_regs_zone_valid)
);

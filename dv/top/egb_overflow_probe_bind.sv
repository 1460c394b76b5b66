bind egb_frame_ctrl egb_overflow_probe u_overflow_probe (
    .clk(clk),
    .rst_n(rst_n),
    .overflow_d(overflow_d)
);

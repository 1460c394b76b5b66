bind egb_hdr egb_hdr_out_probe u_hdr_out_probe (
    .clk(clk),
    .rst_n(rst_n),
    .hdr_fc_valid(hdr_fc_valid),
    .hdr_fc_data(hdr_fc_data),
    .hdr_fc_user(hdr_fc_user),
    .hdr_fc_last(hdr_fc_last),
    .hdr_fc_merged(hdr_fc_merged)
);

bind egb_hdr egb_hdr_chk #(
    .MAX_WIDTH(MAX_WIDTH),
    .HDR_LINES(HDR_LINES)
) u_hdr_chk (
    .pair_hold_valid  (u_pair.hold_valid_q),
    .pair_now         (u_pair.pair_now),
    .pair_cut         (u_pair.cut_now),
    .pair_second_valid(u_pair.second_valid_q),
    .pair_side_valid  (u_pair.side_out_valid),
    .*
);
bind egb_hdr_merge egb_hdr_merge_chk u_hdr_merge_chk (.*);
bind egb_hdr_store egb_hdr_store_chk #(
    .MAX_WIDTH(MAX_WIDTH),
    .HDR_LINES(HDR_LINES)
) u_hdr_store_chk (.*);

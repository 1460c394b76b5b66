bind egb_frame_ctrl egb_frame_ctrl_chk u_frame_ctrl_chk (.*);
bind egb_input_fifo egb_input_fifo_chk #(
    .ENTRY_W(ENTRY_W),
    .DEPTH(DEPTH),
    .WORD_ENTRIES(WORD_ENTRIES),
    .RAM_WORDS(RAM_WORDS)
) u_input_fifo_chk (.*);
bind egb_line_map egb_line_map_chk u_line_map_chk (.*);
bind egb_out egb_out_chk u_out_chk (.*);
bind egb_top egb_model_dma_chk u_model_dma_chk (
    .rst_n       (rst_sync_n),
    .wb_fc_closed(wb_stats_closed),
    .*
);
bind egb_hdr_merge egb_hdr_merge_chk u_hdr_merge_chk (.*);
bind egb_hdr_store egb_hdr_store_chk #(
    .MAX_WIDTH(MAX_WIDTH),
    .HDR_LINES(HDR_LINES)
) u_hdr_store_chk (.*);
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

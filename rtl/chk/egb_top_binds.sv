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
bind egb_hdr_store egb_hdr_store_chk #(
    .MAX_WIDTH(MAX_WIDTH),
    .HDR_LINES(HDR_LINES)
) u_hdr_store_chk (.*);

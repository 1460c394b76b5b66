bind egb_hdr_store egb_hdr_store_chk #(
    .MAX_WIDTH(MAX_WIDTH),
    .HDR_LINES(HDR_LINES)
) u_hdr_store_chk (.*);

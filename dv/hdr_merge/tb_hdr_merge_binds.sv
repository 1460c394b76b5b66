bind egb_hdr_merge egb_hdr_merge_chk u_hdr_merge_chk (.*);

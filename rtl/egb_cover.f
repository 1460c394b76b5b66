rtl/chk/egb_top_cover.sv

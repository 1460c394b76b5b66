rtl/egb_fetch.sv
rtl/egb_writeback.sv

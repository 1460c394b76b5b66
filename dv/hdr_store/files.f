rtl/egb_pkg.sv
rtl/egb_hdr_pkg.sv
rtl/egb_ram_1p.sv
rtl/egb_hdr_store.sv
rtl/chk/egb_hdr_store_chk.sv
dv/hdr_store/tb_hdr_store_binds.sv

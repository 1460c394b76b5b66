rtl/egb_pkg.sv
rtl/egb_ram_1p.sv
-f rtl/hdr.f
rtl/chk/egb_hdr_chk.sv
rtl/chk/egb_hdr_merge_chk.sv
rtl/chk/egb_hdr_store_chk.sv
dv/hdr/tb_hdr_binds.sv

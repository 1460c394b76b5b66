rtl/egb_hdr_pkg.sv
rtl/egb_hdr_curve.sv
rtl/egb_hdr_merge.sv
rtl/egb_hdr_store.sv
rtl/egb_hdr_pair.sv
rtl/egb_hdr.sv

rtl/egb_pkg.sv
rtl/egb_hdr_curve_pkg.sv
rtl/egb_regs.sv
rtl/chk/egb_regs_chk.sv

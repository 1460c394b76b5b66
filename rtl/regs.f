rtl/egb_hdr_curve_pkg.sv
rtl/egb_regs.sv

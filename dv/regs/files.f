rtl/egb_pkg.sv
rtl/egb_regs.sv

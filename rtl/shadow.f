rtl/egb_shadow_pkg.sv
rtl/egb_shadow.sv

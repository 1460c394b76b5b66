rtl/egb_morph_pkg.sv
rtl/egb_morph_pass.sv
rtl/egb_morph.sv

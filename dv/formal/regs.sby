[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang egb_pkg.sv egb_hdr_curve_pkg.sv egb_regs.sv regs_fv.sv --top regs_fv
prep -top regs_fv

[files]
rtl/egb_pkg.sv
rtl/egb_hdr_curve_pkg.sv
rtl/egb_regs.sv
dv/formal/regs_fv.sv

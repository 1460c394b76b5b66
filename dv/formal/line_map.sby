[tasks]
prove

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang egb_pkg.sv egb_line_map.sv line_map_fv.sv --top line_map_fv
prep -top line_map_fv

[files]
rtl/egb_pkg.sv
rtl/egb_line_map.sv
dv/formal/line_map_fv.sv

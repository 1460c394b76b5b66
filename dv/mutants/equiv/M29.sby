[options]
mode prove

[engines]
abc pdr

[script]
read_slang egb_pkg.sv egb_ram_1p.sv egb_fifo.sv egb_input_fifo.sv egb_line_map.sv egb_zone_lookup.sv egb_frame_ctrl.sv egb_line_map_mutant.sv line_map_pair.sv --top line_map_pair
prep -top line_map_pair
# any input fifo behaviour is allowed, since the argument does not depend on it
cutpoint w:u_design.fifo_head w:u_design.fifo_head_valid
opt_clean

[files]
egb_pkg.sv
egb_ram_1p.sv
egb_fifo.sv
egb_input_fifo.sv
egb_line_map.sv
egb_zone_lookup.sv
egb_frame_ctrl.sv
egb_line_map_mutant.sv
line_map_pair.sv

rtl/egb_input_fifo.sv
rtl/egb_line_map.sv
rtl/egb_zone_lookup.sv
rtl/egb_frame_ctrl.sv
rtl/egb_out.sv

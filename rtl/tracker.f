rtl/egb_tracker_pkg.sv
rtl/egb_tracker_rom_log.sv
rtl/egb_tracker_div.sv
rtl/egb_tracker.sv

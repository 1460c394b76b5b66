rtl/egb_stats_pkg.sv
rtl/egb_stats_zone.sv
rtl/egb_mask_writer.sv
rtl/egb_stats.sv
rtl/egb_stats_fork.sv
rtl/egb_stats_gate.sv

rtl/egb_pkg.sv
rtl/egb_stats_gate.sv

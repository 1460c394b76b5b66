rtl/egb_pkg.sv
rtl/egb_fifo.sv
-f rtl/stats.f
rtl/chk/egb_mask_writer_chk.sv
rtl/chk/egb_stats_chk.sv
rtl/chk/egb_stats_fork_chk.sv

rtl/egb_pkg.sv
rtl/egb_hdr_pkg.sv
rtl/egb_ram_1p.sv
rtl/egb_fifo.sv
rtl/egb_reset_sync.sv
-f rtl/regs.f
-f rtl/dma.f
-f rtl/engine.f
-f rtl/tracker.f
-f rtl/fc.f
-f rtl/shadow.f
-f rtl/morph.f
-f rtl/stats.f
rtl/egb_mask_fork.sv
rtl/egb_denoise_pkg.sv
rtl/egb_denoise_rom_strength.sv
rtl/egb_denoise_rom_recip.sv
rtl/egb_denoise_rom_feather.sv
rtl/egb_denoise_filter.sv
rtl/egb_denoise_window.sv
rtl/egb_denoise_mask.sv
rtl/egb_denoise_mix.sv
rtl/egb_denoise_out.sv
rtl/egb_denoise.sv
rtl/egb_hdr_store.sv
rtl/egb_top.sv

rtl/egb_denoise_pkg.sv
rtl/egb_denoise_rom_strength.sv
rtl/egb_denoise_rom_recip.sv
rtl/egb_denoise_rom_feather.sv
rtl/egb_input_fifo.sv
rtl/egb_denoise_filter.sv
rtl/egb_denoise_window.sv
rtl/egb_denoise_mask.sv
rtl/egb_denoise_mix.sv
rtl/egb_denoise_out.sv
rtl/egb_denoise.sv

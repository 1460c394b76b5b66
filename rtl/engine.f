rtl/egb_engine_pkg.sv
rtl/egb_engine_rom_fast.sv
rtl/egb_engine_rom_recip.sv
rtl/egb_engine_match.sv
rtl/egb_engine_chroma.sv
rtl/egb_engine_update.sv
rtl/egb_engine_sort.sv
rtl/egb_engine_pipe.sv
rtl/egb_engine.sv

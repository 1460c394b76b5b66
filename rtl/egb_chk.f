rtl/chk/egb_regs_chk.sv
rtl/chk/egb_tracker_chk.sv
rtl/chk/egb_engine_chk.sv
rtl/chk/egb_fetch_chk.sv
rtl/chk/egb_writeback_chk.sv
rtl/chk/egb_model_dma_chk.sv
rtl/chk/egb_frame_ctrl_chk.sv
rtl/chk/egb_input_fifo_chk.sv
rtl/chk/egb_line_map_chk.sv
rtl/chk/egb_out_chk.sv
rtl/chk/egb_shadow_chk.sv
rtl/chk/egb_morph_chk.sv
rtl/chk/egb_mask_writer_chk.sv
rtl/chk/egb_stats_chk.sv
rtl/chk/egb_stats_fork_chk.sv
rtl/chk/egb_stats_gate_chk.sv
rtl/chk/egb_mask_fork_chk.sv
rtl/chk/egb_denoise_chk.sv
rtl/chk/egb_hdr_store_chk.sv
rtl/chk/egb_top_chk.sv
rtl/chk/egb_top_binds.sv

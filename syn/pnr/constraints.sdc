set clk_period 2777
set input_min 50
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# port budget
# A net between two units is given an arrival time within the cycle. The
# driving unit gets that time for its path to the port, and the receiving unit
# the rest of the period, so every path from a flop of one unit to a flop of
# another is timed within exactly one period.
set unit_arrival 1389
set inputs [all_inputs -no_clocks]
set_input_delay -max $unit_arrival -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max [expr {$clk_period - $unit_arrival}] -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# A net driven straight from a flop needs only the clock insertion, the clock
# to output delay and a port buffer, so it arrives early.
set registered_arrival 700

# ports of the block keep the block's external budget
set block_delay 700

# The few gates of the top level get 100 ps between the units they join:
# the start-of-frame qualifier, the joined end of frame and idle, and the
# select of the video output.
set glue_delay 100

# chains
# Where a ready or a pass-through crosses several units combinationally, the
# arrival of each net on the chain leaves every unit room for its own part.
# The pixel to the engine is late because it leaves the frame controller
# through the line map lookup. The ready back to the frame controller needs
# over 500 ps for a few gates, because hold repair pads every input path by
# about the clock insertion delay against the 50 ps minimum input delay.
set arrival(fc_eng_pix) 1410
set arrival(fc_eng_valid) 1000
set arrival(fc_eng_sof) [expr {$arrival(fc_eng_pix) + $glue_delay}]
set arrival(gate_eng_valid) 1710
set arrival(eng_gate_ready) 2110
set arrival(fc_eng_ready) 2230
set arrival(fetch_eng_ready) 2050
set arrival(fc_out_ready) 1700

# the result queues leave the fork through their read select
set arrival(fork_shadow) 1300
set arrival(fork_denoise) 1250
set arrival(shadow_morph) 1000
set arrival(mask_pix) 1000
set arrival(stats_mask_ready) 1100
set arrival(denoise_mask_ready) 1300
set arrival(mask_morph_ready) 1500
set arrival(morph_shadow_ready) 1900
set arrival(shadow_fork_ready) 2200
set arrival(denoise_fork_ready) 1600

proc arrive_in {time port_names} {
  set ports [get_ports -quiet $port_names]
  if {[llength $ports] > 0} {
    set_input_delay -max $time -clock clk $ports
  }
}

proc arrive_out {time port_names} {
  set ports [get_ports -quiet $port_names]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$::clk_period - $time}] -clock clk $ports
  }
}

# block ports
foreach pattern {apb_* irq s_axis_video_* m_axi_model_* m_axi_mask_* m_axis_video_*} {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max $block_delay -clock clk $port
    } else {
      set_output_delay -max $block_delay -clock clk $port
    }
  }
}

# the blender and the output stage drive the video output through the select
foreach port [get_ports -quiet m_axis_video_t*] {
  if {[get_property $port direction] eq "output"} {
    set_output_delay -max [expr {$block_delay + $glue_delay}] -clock clk $port
  }
}

# reset
# The reset is timed here like data, for recovery and removal. Every unit takes
# it from the synchronizer's last flop, and the synchronizer from the block's
# reset port.
if {[current_design] eq "egb_reset_sync"} {
  set_input_delay -max $block_delay -clock clk [get_ports rst_n]
  arrive_out $registered_arrival rst_sync_n
} else {
  arrive_in $registered_arrival rst_n
}

# exceptions by unit
switch -- [current_design] {
  egb_engine {
    # outputs from flops
    arrive_out $registered_arrival {eng_snap eng_wb_rec eng_wb_valid eng_out_result eng_out_valid
      eng_trk_valid eng_trk_sample eng_fetch_cut eng_regs_read_error}

    # both readys follow the pixel combinationally
    arrive_in $arrival(fc_eng_pix) fc_eng_pix
    arrive_in $arrival(gate_eng_valid) fc_eng_valid
    arrive_out $arrival(eng_gate_ready) fc_eng_ready
    arrive_out $arrival(fetch_eng_ready) fetch_eng_ready

    # from flops of the frame controller, the result fork, the writeback and the tracker
    arrive_in $registered_arrival {fc_snap out_eng_credit wb_eng_credit trk_eng_gain trk_eng_ready}
  }
  egb_frame_ctrl {
    arrive_out $arrival(fc_eng_pix) fc_eng_pix
    arrive_out $arrival(fc_eng_valid) fc_eng_valid
    arrive_in $arrival(fc_eng_ready) fc_eng_ready
    arrive_in $arrival(fc_out_ready) fc_out_ready

    # outputs from flops
    arrive_out $registered_arrival {fc_snap fc_fetch_start fc_fetch_prev_cut fc_regs_overflow
      fc_regs_short_line fc_regs_long_line fc_regs_extra_line fc_regs_cut_frame fc_regs_frame_start
      fc_regs_frame_done}

    # from flops of the register file and the statistics
    arrive_in $registered_arrival {regs_cfg wb_fc_closed}

    # joined at the top level
    arrive_in [expr {$registered_arrival + $glue_delay}] out_fc_eof
    arrive_in $unit_arrival out_fc_idle
  }
  egb_stats_gate {
    # valid and ready pass straight through
    arrive_in $arrival(fc_eng_valid) fc_gate_valid
    arrive_in $arrival(fc_eng_sof) fc_gate_sof
    arrive_in $arrival(eng_gate_ready) eng_gate_ready
    arrive_out $arrival(gate_eng_valid) gate_eng_valid
    arrive_out $arrival(fc_eng_ready) gate_fc_ready

    arrive_in $registered_arrival {stats_gate_start denoise_gate_start}
  }
  egb_out {
    # the ready follows the pixel combinationally
    arrive_out $arrival(fc_out_ready) fc_out_ready

    # the end of frame from a flop, both joined at the top level
    arrive_out $registered_arrival out_fc_eof
    arrive_out [expr {$unit_arrival - $glue_delay}] out_fc_idle
  }
  egb_stats_fork {
    arrive_in $registered_arrival {eng_out_result eng_out_valid}
    arrive_out $registered_arrival fork_eng_credit
    arrive_out $arrival(fork_shadow) {fork_shadow_result fork_shadow_valid}
    arrive_out $arrival(fork_denoise) {fork_denoise_result fork_denoise_valid}
    arrive_in $arrival(shadow_fork_ready) shadow_fork_ready
    arrive_in $arrival(denoise_fork_ready) denoise_fork_ready
  }
  egb_shadow {
    arrive_in $registered_arrival eng_snap
    arrive_in $arrival(fork_shadow) {res_shadow_result res_shadow_valid}
    arrive_in $arrival(morph_shadow_ready) morph_shadow_ready
    arrive_out $arrival(shadow_fork_ready) shadow_res_ready
    arrive_out $arrival(shadow_morph) {shadow_morph_pix shadow_morph_valid}
  }
  egb_morph {
    arrive_in $registered_arrival eng_snap
    arrive_in $arrival(shadow_morph) {cls_morph_pix cls_morph_valid}
    arrive_in $arrival(mask_morph_ready) stats_morph_ready
    arrive_out $arrival(morph_shadow_ready) morph_cls_ready
    arrive_out $registered_arrival {morph_stats_pix morph_stats_valid}
  }
  egb_mask_fork {
    # pixel, valid and ready pass straight through
    arrive_in $registered_arrival {morph_mask_pix morph_mask_valid}
    arrive_out $arrival(mask_pix) {mask_stats_pix mask_stats_valid mask_denoise_pix mask_denoise_valid}
    arrive_in $arrival(stats_mask_ready) stats_mask_ready
    arrive_in $arrival(denoise_mask_ready) denoise_mask_ready
    arrive_out $arrival(mask_morph_ready) mask_morph_ready
  }
  egb_stats {
    arrive_in $registered_arrival eng_snap
    arrive_in $arrival(mask_pix) {morph_stats_pix morph_stats_valid}
    arrive_out $arrival(stats_mask_ready) stats_morph_ready
    arrive_out $registered_arrival {stats_regs_zone_valid stats_regs_zone_count
      stats_regs_zone_frame stats_regs_mask_error stats_gate_start stats_fc_closed}
  }
  egb_denoise {
    arrive_in $registered_arrival eng_snap
    arrive_in $arrival(fork_denoise) {res_denoise_result res_denoise_valid}
    arrive_in $arrival(mask_pix) {mask_denoise_pix mask_denoise_valid}
    arrive_out $arrival(denoise_fork_ready) denoise_res_ready
    arrive_out $arrival(denoise_mask_ready) denoise_mask_ready
    arrive_out $registered_arrival {denoise_gate_start denoise_fc_eof}
    arrive_out [expr {$unit_arrival - $glue_delay}] denoise_idle
  }
  egb_regs {
    arrive_out $registered_arrival regs_cfg
    arrive_in $registered_arrival {trk_regs_gain stats_regs_zone_valid stats_regs_zone_count
      stats_regs_zone_frame}
  }
  egb_tracker {
    arrive_in $registered_arrival {eng_snap eng_trk_valid eng_trk_sample}
    arrive_out $registered_arrival {trk_eng_gain trk_eng_ready trk_regs_gain}
  }
  egb_writeback {
    arrive_in $registered_arrival {eng_snap eng_wb_rec eng_wb_valid}
    arrive_out $registered_arrival wb_eng_credit
  }
  egb_fetch {
    arrive_in $registered_arrival {fc_fetch_start fc_fetch_prev_cut eng_fetch_cut}
    arrive_in $arrival(fetch_eng_ready) fetch_eng_ready
  }
}

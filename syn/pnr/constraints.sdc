set clk_period 2777

create_clock -name clk -period $clk_period [get_ports clk]

# clock uncertainty
# Setup: 20 ps of period jitter of the clock source and 15 ps of skew between
# the clock roots of the units, which the port budget below takes as balanced.
# The skew inside a unit is timed on its own tree, and the launch skew toward
# the reference register is part of the registered launch.
# Hold: the same 15 ps of skew, because jitter does not move the edge that
# launches and the edge that checks hold apart.
set setup_uncertainty 35
set hold_uncertainty 15

# ports of the block: driven by a small buffer of the neighbouring block, and
# loaded with one buffer input (about 0.5 fF) over up to 25 um of wire (about
# 4.5 fF)
set drive_cell BUFx2_ASAP7_75t_R
set drive_pin Y
set port_load 5

# port budget
# Every net between two units is given a wire allowance at the top level, and
# the driving and the receiving unit share the rest of the period. A net that
# leaves a flop of its driver arrives at the registered launch, and its
# receiver gets the rest of the period less the wire. A net that its receiver
# takes straight into a flop, after a mux or a gate or two, leaves the
# receiver the registered capture, and its driver gets the rest.
set wire_delay 150

# Every port delay counts from the clock at a register of the unit, so it
# follows the unit's own insertion at each corner. This takes the top level to
# balance the clocks of all units, as a chip's tree would.

# Registered launch at WC: clock to output, the wire to the port, a port
# buffer, and the skew between the launching register and the one that the
# delays count from. The slowest such output measured takes 322 ps, from the
# register file (regs_hdr_cfg).
set launch_delay 404

# Registered capture at WC: a port buffer, the fanout of an input to both
# entries of a skid buffer, the entry's enable and mux, and the setup time.
set capture_delay 500
set capture_arrival [expr {$clk_period - $wire_delay - $capture_delay}]

# ports of the block keep the block's external budget
set block_delay 700

# a gate of the top level between two units
set glue_delay 100

# Hold at BC: no output measured changes earlier than 75 ps after the clock of
# its register. A driver must hold its outputs that long and a receiver may
# rely on it, so hold repair pads only paths that are short against the skew
# within the unit.
set hold_delay 50

# The layout counts from the unit's first flop, and finding none is an error,
# because the port delays would then count from the ideal clock. Synthesis
# reads this file before mapping and sees no cells of the library, so there
# the maximum delays go on a virtual clock, which it counts from the edge at
# the registers, and hold is not timed.
set mapped [get_cells -quiet -filter "ref_name =~ *_ASAP7_*" *]
if {[llength $mapped] > 0} {
  set registers [concat [get_cells -quiet -filter "ref_name =~ DFF*" *] \
    [get_cells -quiet -filter "ref_name =~ ASYNC_DFF*" *]]
  if {[llength $registers] == 0} {
    error "no flop to count the port delays from"
  }
  set reference [get_pins [get_full_name [lindex $registers 0]]/CLK]
  set budget_clock [list -clock clk -reference_pin $reference]
} else {
  set reference {}
  create_clock -name clk_register -period $clk_period
  set budget_clock [list -clock clk_register]
}
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

proc delay_in {time ports} {
  set_input_delay -max $time {*}$::budget_clock $ports
}

proc delay_out {time ports} {
  set_output_delay -max $time {*}$::budget_clock $ports
}

set inputs [all_inputs -no_clocks]
delay_in [expr {$launch_delay + $wire_delay}] $inputs
delay_out [expr {$clk_period - $launch_delay}] [all_outputs]
if {[llength $reference] > 0} {
  set_input_delay -min $hold_delay -clock clk -reference_pin $reference $inputs
  set_output_delay -min [expr {-$hold_delay}] -clock clk -reference_pin $reference [all_outputs]
}

# arrival at the driver's port, the wire added at the receiver's
proc arrive_in {time port_names} {
  foreach port [get_ports -quiet $port_names] {
    if {[get_property $port direction] eq "input"} {
      delay_in [expr {$time + $::wire_delay}] $port
    }
  }
}

proc arrive_out {time port_names} {
  foreach port [get_ports -quiet $port_names] {
    if {[get_property $port direction] eq "output"} {
      delay_out [expr {$::clk_period - $time}] $port
    }
  }
}

# block ports
foreach pattern {apb_* irq s_axis_video_* m_axi_model_* m_axi_mask_* m_axis_video_*} {
  foreach port [get_ports -quiet $pattern] {
    if {[get_property $port direction] eq "input"} {
      delay_in $block_delay $port
      set_driving_cell -lib_cell $drive_cell -pin $drive_pin $port
    } else {
      delay_out $block_delay $port
      set_load $port_load $port
    }
  }
}

# the blender and the output stage drive the video output through the select
arrive_out [expr {$clk_period - $block_delay - $glue_delay}] m_axis_video_t*

# reset
# The reset is timed like data, for recovery and removal. Every unit takes it
# from the synchronizer's last flop, and the synchronizer from the block's port.
if {[llength [get_ports -quiet rst_sync_n]] > 0} {
  delay_in $block_delay [get_ports rst_n]
}

# exceptions
# Units are told apart by their ports, because not every tool that reads this
# file names the design after the unit.

# nets that the receiver takes straight into a skid buffer
arrive_out $capture_arrival {fc_eng_valid fc_eng_pix fetch_eng_valid fetch_eng_rec
  fork_shadow_valid fork_shadow_result fork_denoise_valid fork_denoise_result
  shadow_morph_valid shadow_morph_pix morph_stats_valid morph_stats_pix
  mask_stats_valid mask_stats_pix mask_denoise_valid mask_denoise_pix fc_out_valid fc_out_pix}
arrive_in $capture_arrival {fc_eng_valid fc_eng_pix fetch_eng_valid fetch_eng_rec
  res_shadow_valid res_shadow_result res_denoise_valid res_denoise_result
  cls_morph_valid cls_morph_pix morph_mask_valid morph_mask_pix
  morph_stats_valid morph_stats_pix mask_denoise_valid mask_denoise_pix fc_out_valid fc_out_pix}

# The idle flags join several state bits behind their flops, and the frame
# controller waits for them only to start a frame, so they get 200 ps more.
# The blender's leaves its port 414 ps after the clock of its register.
set idle_arrival [expr {$launch_delay + 200}]
arrive_out $idle_arrival {eng_fc_idle fetch_fc_idle out_fc_idle denoise_idle}
arrive_in $idle_arrival {eng_fc_idle fetch_fc_idle}

# through the gates of the top level that join the output stage and the blender
arrive_in [expr {$launch_delay + $glue_delay}] out_fc_eof
arrive_in [expr {$idle_arrival + $glue_delay}] out_fc_idle

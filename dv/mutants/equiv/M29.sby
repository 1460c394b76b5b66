# the map's answer reaches only fc_eng_pix.init, which the engine reads only
# with fc_eng_valid, so two facts suffice: the engine task shows that no beat
# reaches the engine before the first invalidation after reset, and the map
# task that from then on the faulty map answers like the design's, whatever
# its inputs do
# the reach task runs the engine fact alone to a bounded depth, and the lookup
# task the answers alone, for the controls
[tasks]
engine engine_side
reach engine_side
map map_side
lookup map_side

[options]
engine: mode prove
engine: depth 2
reach: mode bmc
reach: depth 14
map: mode prove
map: depth 1
lookup: mode bmc
lookup: depth 6

[engines]
smtbmc yices

[script]
read_slang egb_pkg.sv egb_ram_1p.sv egb_fifo.sv egb_input_fifo.sv egb_line_map.sv egb_zone_lookup.sv egb_stats_gate.sv egb_frame_ctrl.sv egb_line_map_mutant.sv line_map_pair.sv --top line_map_pair
prep -top line_map_pair
# the input fifo may do anything, which covers what it really does
cutpoint w:u_design.fifo_head w:u_design.fifo_head_valid
engine_side: chformal -remove line_map_pair/init_equal line_map_pair/next_equal line_map_pair/bits_equal line_map_pair/guards_equal
reach: chformal -remove line_map_pair/bypass_* line_map_pair/queue_pointers
map_side: chformal -remove line_map_pair/engine_after_invalidate line_map_pair/bypass_* line_map_pair/queue_pointers
lookup: chformal -remove line_map_pair/bits_equal line_map_pair/guards_equal
map_side: cutpoint w:u_design.u_line_map.invalidate w:u_design.u_line_map.invalidate_seq w:u_design.u_line_map.frame_seq w:u_design.u_line_map.lookup_line w:u_design.u_line_map.lookup_next_line
opt_clean

[files]
egb_pkg.sv
egb_ram_1p.sv
egb_fifo.sv
egb_input_fifo.sv
egb_line_map.sv
egb_zone_lookup.sv
egb_stats_gate.sv
egb_frame_ctrl.sv
egb_line_map_mutant.sv
line_map_pair.sv

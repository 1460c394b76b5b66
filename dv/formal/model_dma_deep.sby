[tasks]
read_in_order
read_once
read_before_take
read_after_cut
write_in_order
write_once
read_after_write
write_after_read
closed_after_writes
frames_in_order
buffer_two_frames
burst_queue_room

[options]
mode bmc
depth 68
timeout 300

[engines]
abc bmc3

[script]
read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=8 -G MAX_LINES=1 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
prep -flatten -top model_dma_fv
memory_map
opt -fast
# the record data reaches no property, so its bits are cut out of the muxes and registers
bmuxmap
splitcells
opt_clean
opt_dff
opt_clean
# every task keeps one assertion, so that the solver sees only its cone
read_in_order: chformal -assert -remove c:* c:read_in_order %d
read_once: chformal -assert -remove c:* c:read_once %d
read_before_take: chformal -assert -remove c:* c:read_before_take %d
read_after_cut: chformal -assert -remove c:* c:read_after_cut %d
write_in_order: chformal -assert -remove c:* c:write_in_order %d
write_once: chformal -assert -remove c:* c:write_once %d
read_after_write: chformal -assert -remove c:* c:read_after_write %d
write_after_read: chformal -assert -remove c:* c:write_after_read %d
closed_after_writes: chformal -assert -remove c:* c:closed_after_writes %d
frames_in_order: chformal -assert -remove c:* c:frames_in_order %d
buffer_two_frames: chformal -assert -remove c:* c:buffer_two_frames %d
burst_queue_room: chformal -assert -remove c:* c:burst_queue_room %d

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_fetch.sv
rtl/egb_writeback.sv
dv/formal/model_dma_fv.sv

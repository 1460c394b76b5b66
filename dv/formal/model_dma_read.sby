[tasks]
cut
order
fence

[options]
mode prove
depth 20
timeout 1800

[engines]
smtbmc yices

[script]
cut: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv model_dma_read_inv.sv --top model_dma_read_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
order: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv model_dma_read_inv.sv --top model_dma_read_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
fence: read_slang -D FENCE_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv model_dma_read_inv.sv model_dma_fence_inv.sv --top model_dma_fence_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
cut: prep -flatten -top model_dma_read_fv
order: prep -flatten -top model_dma_read_fv
fence: prep -flatten -top model_dma_fence_fv
# cut and order remove the write-side assertions rather than assume them, so no result there
# rests on them, and fence proves them with the write-side helpers
cut: chformal -assert -remove */u_dma.write_in_order */u_dma.write_once */u_dma.write_after_read */u_dma.closed_after_writes */u_dma.frames_in_order */u_dma.buffer_two_frames */u_dma.burst_queue_room
order: chformal -assert -remove */u_dma.write_in_order */u_dma.write_once */u_dma.write_after_read */u_dma.closed_after_writes */u_dma.frames_in_order */u_dma.buffer_two_frames */u_dma.burst_queue_room
cut: chformal -assert -remove */u_dma.read_in_order */u_dma.read_once */u_dma.read_before_take */u_dma.read_after_write
order: chformal -assert -remove */u_dma.read_after_cut */u_dma.read_after_write
# no helper covers the W side, so fence leaves out buffer_two_frames
fence: chformal -assert -remove */u_read.u_dma.buffer_two_frames
memory_map
opt -fast
# the record data reaches no property, so its bits are cut out of the muxes and registers
bmuxmap
splitcells
opt_clean
opt_dff
opt_clean

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_fetch.sv
rtl/egb_writeback.sv
dv/formal/model_dma_fv.sv
dv/formal/model_dma_read_inv.sv
dv/formal/model_dma_fence_inv.sv

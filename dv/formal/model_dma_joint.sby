# read_after_write and write_after_read of the small model, with the writeback's lemma restated in
# the harness's frame numbers and proved by the helpers of model_dma_glue_inv.sv, and the fetch's
# lemma assumed; buffer proves buffer_two_frames with the W-side helpers, assuming what prove proves
[tasks]
prove
buffer

[options]
prove: mode prove
prove: depth 2
buffer: mode prove
buffer: depth 2
prove: timeout 1200
buffer: timeout 600

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D WRITE_INV -D GLUE_CHECK egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv model_dma_read_inv.sv fetch_fence_lemma.sv model_dma_joint_fv.sv --top model_dma_joint_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
buffer: read_slang -D WRITE_INV -D BUFFER_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv model_dma_read_inv.sv fetch_fence_lemma.sv model_dma_joint_fv.sv --top model_dma_joint_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
prep -flatten -top model_dma_joint_fv
# the helpers and properties proved by the read and write tasks are assumed, and buffer assumes
# the two properties and the restated lemma that prove proves
prove: chformal -assert -remove */u_read.u_dma.buffer_two_frames
prove: chformal -assert2assume */u_read.* */u_read.u_dma.read_after_write */u_read.u_dma.write_after_read %u %d
buffer: chformal -assert2assume */u_read.* */u_read.u_dma.buffer_two_frames */u_read.u_dma.g_bq_beats* */u_read.u_dma.inv_bq_bursts */u_read.u_dma.inv_close_written */u_read.u_dma.inv_read_beat */u_read.u_dma.inv_stage_tail */u_read.u_dma.inv_w_gap */u_read.u_dma.inv_wout_next */u_read.u_dma.inv_wout_pointers */u_read.u_dma.inv_wout_room */u_read.u_dma.inv_wout_window */u_read.u_dma.inv_wq_pointers */u_read.u_dma.inv_writes_split %u %u %u %u %u %u %u %u %u %u %u %u %d
memory_map
opt -fast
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
dv/formal/model_dma_write_inv.sv
dv/formal/model_dma_wbuf_inv.sv
dv/formal/fetch_fence_lemma.sv
dv/formal/model_dma_glue_inv.sv
dv/formal/model_dma_joint_fv.sv

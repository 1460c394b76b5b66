# k-induction of the write side of the small model, with the helper invariants of
# model_dma_write_inv.sv proved in the same run
[tasks]
write
buffer
wside
all

[options]
mode prove
depth 1

[engines]
# yices had not closed the induction step after 10 minutes, bitwuzla closes it in under 2
smtbmc bitwuzla

[script]
write: read_slang -D WRITE_ONLY -D WRITE_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
all: read_slang -D WRITE_ONLY -D WRITE_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
buffer: read_slang -D WRITE_ONLY -D WRITE_INV -D BUFFER_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
wside: read_slang -D WRITE_ONLY -D WRITE_INV -D BUFFER_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
prep -flatten -top model_dma_fv
# the two properties that also depend on the read side and the fence have no invariants yet
write: chformal -assert -remove model_dma_fv/write_after_read model_dma_fv/buffer_two_frames
wside: chformal -assert -remove model_dma_fv/write_after_read model_dma_fv/buffer_two_frames
# buffer and wside add the W-side helpers, with and without the two-frame bound, and the
# induction step of both still fails
buffer: chformal -assert -remove model_dma_fv/write_after_read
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
dv/formal/model_dma_write_inv.sv
dv/formal/model_dma_wbuf_inv.sv

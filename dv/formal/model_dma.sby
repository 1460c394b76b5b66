[tasks]
bmc full_size
short
order
pdr full_size
small_bmc small small_run
small_abc small small_run
small_pdr small small_run
small_bounds small
small_cut small

[options]
bmc: mode bmc
bmc: depth 23
short: mode bmc
short: depth 34
order: mode bmc
order: depth 4
pdr: mode prove
pdr: timeout 300
small_bmc: mode bmc
small_bmc: depth 114
small_bmc: timeout 3600
small_abc: mode bmc
small_abc: depth 114
small_abc: timeout 1800
small_pdr: mode prove
small_pdr: timeout 300
small_cut: mode bmc
small_cut: depth 114
small_cut: timeout 1800
small_bounds: mode bmc
small_bounds: depth 114
small_bounds: timeout 1800

[engines]
bmc: smtbmc bitwuzla
short: smtbmc bitwuzla
order: abc bmc3
pdr: abc pdr
small_bmc: smtbmc bitwuzla
small_abc: abc bmc3
small_pdr: abc pdr
small_bounds: abc bmc3
small_cut: abc bmc3

[script]
full_size: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv
short: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FRAME_MAX_WIDTH=64 -G MAX_LINES=1 -G BASE_W=7
order: read_slang -D ORDER_ONLY egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FRAME_MAX_WIDTH=64 -G MAX_LINES=1 -G BASE_W=7
small_run: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
small_bounds: read_slang -D BOUNDS_ONLY egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
small_cut: read_slang -D CUT_ONLY egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FETCH_BURST_BEATS=2 -G MAX_WIDTH=16 -G FRAME_MIN_WIDTH=8 -G FRAME_MAX_WIDTH=10 -G MAX_LINES=2 -G BASE_W=13 -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
prep -flatten -top model_dma_fv
memory_map
opt -fast
# the record data reaches no property, so its bits are cut out of the muxes and registers
small: bmuxmap
small: splitcells
small: opt_clean
small: opt_dff
small: opt_clean

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_fetch.sv
rtl/egb_writeback.sv
dv/formal/model_dma_fv.sv

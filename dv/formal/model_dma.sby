[tasks]
bmc full_size
short
pdr full_size

[options]
bmc: mode bmc
bmc: depth 20
short: mode bmc
short: depth 28
pdr: mode prove
pdr: timeout 300

[engines]
bmc: abc bmc3
short: abc bmc3
pdr: abc pdr

[script]
full_size: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv
short: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv -G FRAME_MAX_WIDTH=64 -G MAX_LINES=1 -G BASE_W=7
prep -flatten -top model_dma_fv
memory_map
opt -fast

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_fetch.sv
rtl/egb_writeback.sv
dv/formal/model_dma_fv.sv

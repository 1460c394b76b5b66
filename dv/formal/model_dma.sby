[tasks]
bmc
prove
pdr
bounds
cover

[options]
bmc: mode bmc
bmc: depth 40
prove: mode prove
pdr: mode prove
prove: depth 24
bounds: mode bmc
bounds: depth 24
cover: mode cover
cover: depth 60

[engines]
bmc: abc bmc3
prove: smtbmc yices
pdr: abc pdr
bounds: smtbmc yices
cover: smtbmc yices

[script]
~bounds: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv
bounds: read_slang -D BOUNDS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv egb_writeback.sv model_dma_fv.sv --top model_dma_fv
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

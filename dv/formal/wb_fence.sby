# the writeback's line fence alone, with free engine frames, AXI timing, errors and reset
[tasks]
lemma
bmc
cover

[options]
lemma: mode prove
lemma: depth 1
lemma: timeout 300
bmc: mode bmc
bmc: depth 20
bmc: timeout 300
cover: mode cover
cover: depth 40
cover: timeout 300

[engines]
# yices had not closed the induction step after 10 minutes, bitwuzla closes it in about 2
smtbmc bitwuzla

[script]
read_slang -D FENCE_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv wb_fence_fv.sv --top wb_fence_fv
prep -flatten -top wb_fence_fv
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
rtl/egb_writeback.sv
dv/formal/wb_fence_fv.sv
dv/formal/wb_fence_inv.sv

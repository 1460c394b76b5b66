[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
prep -flatten -top writeback_fv
memory_map
opt -fast

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_writeback.sv
dv/formal/writeback_fv.sv

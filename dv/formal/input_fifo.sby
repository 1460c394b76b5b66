[tasks]
prove
prove_wide

[options]
mode prove

[engines]
abc pdr

[script]
prove: read_slang egb_pkg.sv egb_ram_1p.sv egb_input_fifo.sv input_fifo_fv.sv --top input_fifo_fv -G ENTRY_W=128 -G DEPTH=6
prove_wide: read_slang egb_pkg.sv egb_ram_1p.sv egb_input_fifo.sv input_fifo_fv.sv --top input_fifo_fv -G ENTRY_W=64 -G DEPTH=8
prep -flatten -top input_fifo_fv
memory_map
opt -fast

[files]
rtl/egb_pkg.sv
rtl/egb_ram_1p.sv
rtl/egb_input_fifo.sv
dv/formal/input_fifo_fv.sv

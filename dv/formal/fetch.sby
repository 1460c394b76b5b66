[tasks]
bmc full_size
short
cover full_size
progress

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 44
progress: mode bmc
progress: depth 60
short: mode bmc
short: depth 36

[engines]
smtbmc bitwuzla

[script]
full_size: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fv.sv --top fetch_fv
short: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fv.sv --top fetch_fv -G FRAME_MAX_WIDTH=64 -G MIN_LINES=1 -G MAX_LINES=1
progress: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fv.sv --top fetch_fv -G PROGRESS=1 -G FRAME_MAX_WIDTH=64 -G MIN_LINES=1 -G MAX_LINES=1 -G PROGRESS_LIMIT=56
prep -flatten -top fetch_fv
memory_map
opt -fast

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_fetch.sv
dv/formal/fetch_fv.sv

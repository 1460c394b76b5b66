[tasks]
prove
prove_small
cover
progress

[options]
timeout 300
prove: mode prove
prove: depth 12
prove_small: mode prove
prove_small: depth 26
cover: mode cover
cover: depth 44
progress: mode bmc
progress: depth 60
# writing a trace of 60 clocks with the buffer ram takes minutes
progress: vcd off

[engines]
prove: smtbmc yices
prove_small: smtbmc yices
cover: smtbmc yices
progress: smtbmc bitwuzla

[script]
prove: read_slang -D FETCH_HELPERS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fv.sv --top fetch_fv
prove_small: read_slang -D FETCH_HELPERS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fv.sv --top fetch_fv -G MAX_WIDTH=16 -G BURST_BEATS=2 -G FRAME_MIN_WIDTH=8 -G MAX_LINES=2 -G BASE_W=13
cover: read_slang -D FETCH_COVERS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fv.sv --top fetch_fv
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

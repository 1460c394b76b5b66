[tasks]
prove
prove_full
cover

[options]
timeout 300
prove: mode prove
prove: depth 20
prove_full: mode prove
prove_full: depth 20
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
prove_full: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FENCE_HELPERS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fence_lemma.sv fetch_fence_fv.sv --top fetch_fence_fv
prove_full: read_slang -D FENCE_HELPERS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fence_lemma.sv fetch_fence_fv.sv --top fetch_fence_fv -G MAX_WIDTH=128 -G BURST_BEATS=16 -G FRAME_MIN_WIDTH=64 -G MAX_LINES=3 -G BASE_W=14
cover: read_slang -D FENCE_COVERS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_fetch.sv fetch_fence_lemma.sv fetch_fence_fv.sv --top fetch_fence_fv
prep -flatten -top fetch_fence_fv
memory_map
opt -fast

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_fetch.sv
dv/formal/fetch_fence_lemma.sv
dv/formal/fetch_fence_fv.sv

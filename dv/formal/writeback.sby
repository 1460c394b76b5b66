# bmc checks every property to 16 clocks. With the helpers of writeback_inv.sv, prove proves the
# W-side properties without a bound at full size, and prove_small and prove_full also the AW-side
# ones, with the smallest queues and at full size
[tasks]
bmc
cover
prove
prove_small
prove_full

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 2
prove: timeout 300
prove_small: mode prove
prove_small: depth 2
prove_small: timeout 300
prove_full: mode prove
prove_full: depth 2
prove_full: timeout 1800

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
cover: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
prove: read_slang -D WRITEBACK_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
prove_full: read_slang -D WRITEBACK_INV -D WRITEBACK_AW_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
prove_small: read_slang -D WRITEBACK_INV -D WRITEBACK_AW_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv -G WB_CREDITS=4 -G WB_BUF_WORDS=8 -G WB_WRITES_MAX=2 -G WB_AWQ_DEPTH=4
prep -flatten -top writeback_fv
# the fence and report properties have no helpers and stay bounded
prove: chformal -assert -remove writeback_fv/write_in_order writeback_fv/write_split writeback_fv/write_only_received writeback_fv/write_no_4k_cross writeback_fv/write_strobe
prove: chformal -assert -remove writeback_fv/fence_reset writeback_fv/fence_frame writeback_fv/fence_lines_acked writeback_fv/fence_closed_acked writeback_fv/report_acked writeback_fv/report_cut_line writeback_fv/report_in_order
prove_small: chformal -assert -remove writeback_fv/fence_reset writeback_fv/fence_frame writeback_fv/fence_lines_acked writeback_fv/fence_closed_acked writeback_fv/report_acked writeback_fv/report_cut_line writeback_fv/report_in_order
prove_full: chformal -assert -remove writeback_fv/fence_reset writeback_fv/fence_frame writeback_fv/fence_lines_acked writeback_fv/fence_closed_acked writeback_fv/report_acked writeback_fv/report_cut_line writeback_fv/report_in_order
memory_map
opt -fast
# the record data reaches no property of the proofs, so its bits are cut out of the muxes and
# registers
prove: bmuxmap
prove_small: bmuxmap
prove_full: bmuxmap
prove: splitcells
prove_small: splitcells
prove_full: splitcells
prove: opt_clean
prove_small: opt_clean
prove_full: opt_clean
prove: opt_dff
prove_small: opt_dff
prove_full: opt_dff
prove: opt_clean
prove_small: opt_clean
prove_full: opt_clean

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_writeback.sv
dv/formal/writeback_fv.sv
dv/formal/writeback_inv.sv

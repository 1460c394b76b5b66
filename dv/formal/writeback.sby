# bmc checks every property to 16 clocks; prove proves the W-side properties without a bound with
# the helpers of writeback_inv.sv
[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
prove: mode prove
prove: depth 2
prove: timeout 300

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
cover: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
prove: read_slang -D WRITEBACK_INV egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv writeback_fv.sv --top writeback_fv
prep -flatten -top writeback_fv
prove: chformal -assert -remove writeback_fv/write_in_order writeback_fv/write_split writeback_fv/write_only_received writeback_fv/write_no_4k_cross writeback_fv/write_strobe writeback_fv/fence_reset writeback_fv/fence_frame writeback_fv/fence_lines_acked writeback_fv/fence_closed_acked writeback_fv/report_acked writeback_fv/report_in_order
memory_map
opt -fast
# the record data reaches no property of prove, so its bits are cut out of the muxes and registers
prove: bmuxmap
prove: splitcells
prove: opt_clean
prove: opt_dff
prove: opt_clean

[files]
rtl/egb_pkg.sv
rtl/egb_fifo.sv
rtl/egb_ram_1p.sv
rtl/egb_writeback.sv
dv/formal/writeback_fv.sv
dv/formal/writeback_inv.sv

# bounded: the miter holds to the depth below, the control fails at step 8
[tasks]
miter
control

[options]
miter: mode bmc
miter: depth 11
control: mode bmc
control: depth 10
control: expect fail

[engines]
abc bmc3

[script]
miter: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
control: read_slang -DNO_EOF_RULE egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
prep -top m22_miter
memory_map
opt_clean

[files]
egb_pkg.sv
egb_fifo.sv
egb_ram_1p.sv
egb_writeback.sv
egb_writeback_gate.sv
M22_miter.sv

[tasks]
miter
induction
control
queue
queue_control

[options]
miter: mode bmc
miter: depth 11
induction: mode prove
induction: depth 2
control: mode bmc
control: depth 10
control: expect fail
queue: mode prove
queue: depth 1
queue_control: mode bmc
queue_control: depth 72
queue_control: expect fail

[engines]
smtbmc yices

[script]
miter: read_slang -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
induction: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
control: read_slang -DNO_EOF_RULE -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
queue: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_queue.sv --top m22_queue
queue_control: read_slang -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback_open.sv M22_queue.sv --top m22_queue
miter: prep -top m22_miter
induction: prep -top m22_miter
control: prep -top m22_miter
queue: prep -top m22_queue
queue_control: prep -top m22_queue
memory_map
splitcells
opt_clean


[files]
egb_pkg.sv
egb_fifo.sv
egb_ram_1p.sv
egb_writeback.sv
egb_writeback_gate.sv
egb_writeback_open.sv
M22_miter.sv
M22_queue.sv

# bounded: the miter holds to the depth below, the control fails at step 8
# the queue task shows why no deeper proof is made: under the rules of the
# writeback's own interface the burst queue can overflow, which drops bursts
# and with them the change of frame tag that keeps the flag unread
[tasks]
miter
control
queue

[options]
miter: mode bmc
miter: depth 11
control: mode bmc
control: depth 10
control: expect fail
queue: mode cover
queue: depth 30

[engines]
miter: abc bmc3
control: abc bmc3
queue: smtbmc yices

[script]
miter: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
control: read_slang -DNO_EOF_RULE egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
queue: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_queue.sv --top m22_queue
miter: prep -top m22_miter
control: prep -top m22_miter
queue: prep -top m22_queue
# the buffer's data plays no part in the queue
queue: cutpoint w:u_writeback.u_buffer.rdata
~queue: memory_map
opt_clean

[files]
egb_pkg.sv
egb_fifo.sv
egb_ram_1p.sv
egb_writeback.sv
egb_writeback_gate.sv
M22_miter.sv
M22_queue.sv

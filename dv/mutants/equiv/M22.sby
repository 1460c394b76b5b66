# M22 inverts the tail flag that an even record writes into the beat stage.
# The proof is in two steps, each unbounded by k-induction.
#
# order: on one copy of the writeback, under the engine's credit and framing
# rules, the response taken after an entry with frame_end set always starts a
# new frame. The helpers hold the tag of every entry from the beat stage
# through both queues to the response side.
#
# lockstep: the writeback and its faulty copy hold equal registers but for
# three places. The beat stage's tail flag may differ while the beat stage
# holds no beat or holds one that ends its frame (an even record forms a beat
# only with eof). A queued tail flag may differ only in an entry with
# frame_end set, and pending_err_q only after such an entry's response. The
# order property, assumed there on the writeback, keeps every response that
# reads pending_err_q away from those entries, so the outputs are equal.

[tasks]
order
order_cover
order_control
lockstep
lockstep_control
queue
queue_control
miter
control

[options]
order: mode prove
order: depth 1
order_cover: mode cover
order_cover: depth 16
order_control: mode bmc
order_control: depth 12
order_control: expect fail
lockstep: mode prove
lockstep: depth 1
lockstep_control: mode bmc
lockstep_control: depth 4
lockstep_control: expect fail
queue: mode prove
queue: depth 1
queue_control: mode bmc
queue_control: depth 72
queue_control: expect fail
miter: mode bmc
miter: depth 11
control: mode bmc
control: depth 10
control: expect fail

[engines]
# the lockstep runs on bitwuzla, because yices had not closed its induction
# step after 15 minutes
order: smtbmc yices
order_cover: smtbmc yices
order_control: smtbmc yices
lockstep: smtbmc bitwuzla
lockstep_control: smtbmc bitwuzla
queue: smtbmc yices
queue_control: smtbmc yices
miter: smtbmc yices
control: smtbmc yices

[script]
order: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_order.sv --top m22_order
order_cover: read_slang -DCOVER -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_order.sv --top m22_order
order_control: read_slang -DNO_EOF_RULE -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_order.sv --top m22_order
lockstep: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
lockstep_control: read_slang -DDATA_BITS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_odd.sv M22_miter.sv --top m22_miter
queue: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_queue.sv --top m22_queue
queue_control: read_slang -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback_open.sv M22_queue.sv --top m22_queue
miter: read_slang -DBOUNDED -DDATA_BITS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
control: read_slang -DNO_EOF_RULE -DBOUNDED -DDATA_BITS egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv egb_writeback_gate.sv M22_miter.sv --top m22_miter
order: prep -top m22_order
order_cover: prep -top m22_order
order_control: prep -top m22_order
lockstep: prep -top m22_miter
lockstep_control: prep -top m22_miter
miter: prep -top m22_miter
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
egb_writeback_odd.sv
egb_writeback_open.sv
M22_miter.sv
M22_order.sv
M22_queue.sv

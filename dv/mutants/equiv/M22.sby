# Two properties of the writeback, each unbounded by k-induction under the
# engine's credit and framing rules.
#
# order: the response taken after an entry with frame_end set always starts a
# new frame. The helpers hold the tag of every entry from the beat stage
# through both queues to the response side.
#
# queue: no push meets a full burst queue.

[tasks]
order
order_cover
order_control
queue
queue_control

[options]
order: mode prove
order: depth 1
order_cover: mode cover
order_cover: depth 16
order_control: mode bmc
order_control: depth 12
order_control: expect fail
queue: mode prove
queue: depth 1
queue_control: mode bmc
queue_control: depth 72
queue_control: expect fail

[engines]
order: smtbmc yices
order_cover: smtbmc yices
order_control: smtbmc yices
queue: smtbmc yices
queue_control: smtbmc yices

[script]
order: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_order.sv --top m22_order
order_cover: read_slang -DCOVER -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_order.sv --top m22_order
order_control: read_slang -DNO_EOF_RULE -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_order.sv --top m22_order
queue: read_slang egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback.sv M22_queue.sv --top m22_queue
queue_control: read_slang -DBOUNDED egb_pkg.sv egb_fifo.sv egb_ram_1p.sv egb_writeback_open.sv M22_queue.sv --top m22_queue
order: prep -top m22_order
order_cover: prep -top m22_order
order_control: prep -top m22_order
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
egb_writeback_open.sv
M22_order.sv
M22_queue.sv

# the fault is a reset value, so sim writes the state after one reset
# cycle back as initial values, which the proofs then start from
# units and FIFOs that never see the fetch snapshot, the HDR merge among them,
# become boxes, and their inputs are proved equal like any other net
[gold]
read_slang -F gold/files.f --top egb_top --keep-hierarchy
prep -top egb_top
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox egb_engine* egb_writeback* egb_tracker* egb_out* egb_regs* egb_ram_1p* egb_input_fifo* egb_line_map* egb_denoise* egb_shadow* egb_morph* egb_stats* egb_mask_fork* egb_mask_writer* egb_fifo* egb_zone_lookup* egb_hdr*
flatten

[gate]
read_slang -F gate/files.f --top egb_top --keep-hierarchy
prep -top egb_top
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox egb_engine* egb_writeback* egb_tracker* egb_out* egb_regs* egb_ram_1p* egb_input_fifo* egb_line_map* egb_denoise* egb_shadow* egb_morph* egb_stats* egb_mask_fork* egb_mask_writer* egb_fifo* egb_zone_lookup* egb_hdr*
flatten

[script]
memory_map
opt_clean

# the fetch reads the snapshot only with a start, so the start, the parity
# and the fetch's snapshot register with its load stay inside the partitions
# of the fetch registers
[match *]
gold-nomatch *fetch_parity_q
gate-nomatch *fetch_parity_q
gold-nomatch *fetch_snap_write
gate-nomatch *fetch_snap_write
gold-nomatch *fetch_snap_q
gate-nomatch *fetch_snap_q
gold-nomatch *fetch_start_q
gate-nomatch *fetch_start_q
gold-nomatch *fc_fetch_start
gate-nomatch *fc_fetch_start
gold-nomatch *fc_fetch_snap
gate-nomatch *fc_fetch_snap

# one partition per net rather than per bit
[collect egb_top]
join *

# the snapshot pair goes to the word-level solver, which proves it in seconds
# where bit-level SAT takes more than a minute
[strategy word]
use sby
depth 1
engine smtbmc bitwuzla
apply egb_top.u_frame_ctrl.snap_q

[strategy sat]
use sat
depth 1

# unbounded, for the partitions that sat leaves open
[strategy pdr]
use sby
depth 5
engine abc pdr

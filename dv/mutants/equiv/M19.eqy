# the fault is a reset value, so sim writes the state after one reset cycle
# back as initial values, which the proofs then start from
# the buffer RAMs stay boxes, since the 64 KB buffer would not map to flops,
# and their inputs are proved equal like any other net
[gold]
read_slang -F gold/files.f --top egb_fetch --keep-hierarchy
prep -top egb_fetch
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox egb_ram_1p*

[gate]
read_slang -F gate/files.f --top egb_fetch --keep-hierarchy
prep -top egb_fetch
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox egb_ram_1p*

[script]
memory_map
opt_clean

# frame history and the fence gate form one partition, so that its state
# starts from reset instead of from cut points
[match *]
gold-nomatch wait_closed_q
gate-nomatch wait_closed_q
gold-nomatch had_frame_q
gate-nomatch had_frame_q
gold-nomatch prev_valid_q
gate-nomatch prev_valid_q
gold-nomatch fence_ok
gate-nomatch fence_ok

# one partition per net rather than per bit
[collect egb_fetch]
join *

[strategy sat]
use sat
depth 1

# unbounded, for the partition that sat leaves open
[strategy pdr]
use sby
depth 5
engine abc pdr

# the fault only writes the highest tracker gain with the value that it
# already holds, so every register matches and each one is proved alone
[gold]
read_slang -F gold/files.f --top egb_regs --keep-hierarchy
prep -top egb_regs

[gate]
read_slang -F gate/files.f --top egb_regs --keep-hierarchy
prep -top egb_regs

[script]
opt_clean

# one partition per net rather than per bit
[collect egb_regs]
join *

# the shadow copy's next state writes zone fields at a register index, which bit-level
# SAT takes more than half an hour to unroll, so the word-level solver proves that net
[strategy word]
use sby
depth 1
engine smtbmc bitwuzla
apply egb_regs.cfg_shadow_d

[strategy sat]
use sat
depth 1

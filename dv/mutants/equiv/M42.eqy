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

[strategy sat]
use sat
depth 1

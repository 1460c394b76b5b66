[gold]
read_slang -F gold/files.f --top egb_out
prep -top egb_out

[gate]
read_slang -F gate/files.f --top egb_out
prep -top egb_out

[script]
memory_map
opt_clean

[strategy sat]
use sat
depth 1

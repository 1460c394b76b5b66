[gold]
read_slang -F gold/files.f --top egb_engine_update

[gate]
read_slang -F gate/files.f --top egb_engine_update

[script]
prep -top egb_engine_update
# the reciprocal table is read as a memory, which the sat strategy refuses
memory_map
opt_clean

[strategy sat]
use sat
depth 1

# reached only by a partition that sat leaves open, where it gives a counterexample
[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla

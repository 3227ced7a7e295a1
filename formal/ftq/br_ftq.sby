# Unbounded proof by k-induction at 4, 5 and 6 entries
[tasks]
depth4
depth5
depth6

[options]
mode prove
depth4: depth 12
depth5: depth 14
depth6: depth 16

[engines]
smtbmc bitwuzla

[script]
depth4: read_slang -I . -G DEPTH=4 --top br_ftq_formal br_ftq_store.v br_ftq_read.v br_ftq_commit.v br_ftq_pair.v br_ftq.v br_ftq_formal.sv
depth5: read_slang -I . -G DEPTH=5 --top br_ftq_formal br_ftq_store.v br_ftq_read.v br_ftq_commit.v br_ftq_pair.v br_ftq.v br_ftq_formal.sv
depth6: read_slang -I . -G DEPTH=6 --top br_ftq_formal br_ftq_store.v br_ftq_read.v br_ftq_commit.v br_ftq_pair.v br_ftq.v br_ftq_formal.sv
prep -top br_ftq_formal

[files]
../../rtl/br_defs.vh
../../rtl/br_ftq_ptr.vh
../../rtl/br_ftq_store.v
../../rtl/br_ftq_read.v
../../rtl/br_ftq_commit.v
../../rtl/br_ftq_pair.v
../../rtl/br_ftq.v
br_ftq_formal.sv

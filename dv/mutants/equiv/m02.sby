[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang gold_named.v gate_named.v m02_miter.sv --top m02_miter
prep -top m02_miter
memory_map
opt -keepdc

[files]
br_defs.vh ../../../rtl/br_defs.vh
gold_named.v
gate_named.v
m02_miter.sv

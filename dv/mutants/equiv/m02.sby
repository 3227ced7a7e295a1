[tasks]
unique
miter

[options]
mode prove
depth 1

[engines]
smtbmc --nomem yices

[script]
unique: read_slang gold_named.v gate_named.v m02_miter.sv --top m02_miter
miter: read_slang -D UNIQUE_PROVED gold_named.v gate_named.v m02_miter.sv --top m02_miter
prep -top m02_miter

[files]
br_defs.vh ../../../rtl/br_defs.vh
gold_named.v
gate_named.v
m02_miter.sv

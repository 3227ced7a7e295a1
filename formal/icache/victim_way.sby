[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I . br_icache_repl.v br_icache_victim_formal.sv --top br_icache_victim_formal
prep -top br_icache_victim_formal

[files]
../../rtl/br_defs.vh
../../rtl/br_icache_repl.v
br_icache_victim_formal.sv

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . br_icache_mshr.v br_icache_mshr_formal.sv --top br_icache_mshr_formal
prep -top br_icache_mshr_formal

[files]
../../rtl/br_defs.vh
../../rtl/br_icache_mshr.v
br_icache_mshr_formal.sv

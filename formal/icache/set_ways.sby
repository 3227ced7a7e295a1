[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . br_icache_mshr.v br_icache_ways_formal.sv --top br_icache_ways_formal
prep -top br_icache_ways_formal

[files]
../../rtl/br_defs.vh
../../rtl/br_icache_mshr.v
br_icache_ways_formal.sv

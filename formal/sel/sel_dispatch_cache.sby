[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I. fv_sel_dispatch_cache.sv br_sel_dispatch.v --top fv_sel_dispatch_cache
prep -top fv_sel_dispatch_cache

[files]
../../rtl/br_defs.vh
../../rtl/br_func.vh
../../rtl/br_sel_dispatch.v
fv_sel_dispatch_cache.sv

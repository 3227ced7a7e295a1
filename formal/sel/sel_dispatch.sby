[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I. fv_sel_dispatch.sv br_sel_dispatch.v --top fv_sel_dispatch
prep -top fv_sel_dispatch

[files]
../../rtl/br_defs.vh
../../rtl/br_func.vh
../../rtl/br_sel_dispatch.v
fv_sel_dispatch.sv

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 18
cover: mode cover
cover: depth 18

[engines]
smtbmc yices

[script]
read_slang -I. fv_sel_progress.sv br_sel_dispatch.v br_sel_merge.v --top fv_sel_progress
prep -top fv_sel_progress

[files]
../../rtl/br_defs.vh
../../rtl/br_func.vh
../../rtl/br_sel_dispatch.v
../../rtl/br_sel_merge.v
fv_sel_progress.sv

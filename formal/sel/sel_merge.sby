[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -I. fv_sel_merge.sv br_sel_merge.v --top fv_sel_merge
prep -top fv_sel_merge

[files]
../../rtl/br_defs.vh
../../rtl/br_func.vh
../../rtl/br_sel_merge.v
fv_sel_merge.sv

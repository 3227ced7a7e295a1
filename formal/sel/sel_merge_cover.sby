[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -I. fv_sel_merge_cover.sv br_sel_merge.v --top fv_sel_merge_cover
prep -top fv_sel_merge_cover

[files]
../../rtl/br_defs.vh
../../rtl/br_func.vh
../../rtl/br_sel_merge.v
fv_sel_merge_cover.sv

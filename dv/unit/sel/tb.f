+incdir+rtl
rtl/br_uopq.v
rtl/br_sel_uoc_cut.v
rtl/br_sel_uoc.v
rtl/br_sel_dispatch.v
rtl/br_sel_u4.v
rtl/br_sel_merge.v
rtl/br_sel.v
dv/sva/br_sva_pkg.sv
dv/sva/br_uopq_checker.sv
dv/sva/br_sel_checker.sv
dv/unit/sel/tb_sel.sv

+incdir+rtl
rtl/br_sel_uoc_cut.v
rtl/br_sel_uoc.v
dv/sva/br_sva_pkg.sv
dv/sva/br_sel_uoc_checker.sv
dv/unit/seluoc/tb_seluoc.sv

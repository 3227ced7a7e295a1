+incdir+rtl
rtl/br_pmp_napot.v
rtl/br_pmp.v
rtl/br_itlb_lookup.v
rtl/br_itlb.v
dv/sva/br_sva_pkg.sv
dv/sva/br_itlb_checker.sv
dv/unit/itlb/tb_br_itlb.sv

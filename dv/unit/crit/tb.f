+incdir+rtl
rtl/br_crit.v
dv/sva/br_sva_pkg.sv
dv/sva/br_crit_checker.sv
dv/unit/crit/tb_crit.sv
